// Out-of-time background sums per group, two banks by nibble tag, handed over in the restart orbit.
module ulm_bkg_count (
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_bkg_if.dst in,
    ulm_brdo_if.src rdo,
    ulm_err_if.src err,
    ulm_stat_if.bkg stat
);
  import ulm_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = clk ^ rst_n ^ in.valid ^ (|in.oot) ^ (|in.check) ^ (|in.ctx) ^ ctx.soft_reset ^
      cfg.cfg.sec_bkg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rdo.valid = 1'b0;
  assign rdo.tag = '0;
  assign rdo.group = '0;
  assign rdo.sum = '0;
  assign rdo.parity = 1'b0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign stat.bkg_idle = 1'b1;

endmodule
