// Per-bunch auxiliary histogram: leading-edge bins, pair coincidences and out-of-time sums.
// Placeholder with the unit's ports, until the unit is built.
module ulm_aux_hist (
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_aux_if.dst in,
    ulm_ardo_if.src rdo,
    ulm_err_if.src err,
    ulm_stat_if.aux stat,
    ulm_bist_if.ram bist
);
  import ulm_pkg::*;

  assign rdo.valid = 1'b0;
  assign rdo.tag = '0;
  assign rdo.bunch = '0;
  assign rdo.word = '0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign stat.aux_idle = 1'b1;
  assign bist.fail = '0;

endmodule
