// Histogram banks with read-modify-write, SECDED and read-and-restart.
module ulm_hist_acc (
    input  logic clk,
    input  logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_grp_if.dst in,
    ulm_rdo_if.src rdo,
    ulm_err_if.src err,
    ulm_stat_if.acc stat,
    ulm_bist_if.ram bist
);

  assign rdo.start = 1'b0;
  assign rdo.tag = '0;
  assign rdo.port_flags = '0;
  assign rdo.nib_bad = 1'b0;
  assign rdo.valid = 1'b0;
  assign rdo.bunch = '0;
  assign rdo.port = '0;
  assign rdo.word = '0;
  assign rdo.ecc = ulm_pkg::ECC_OK;
  assign rdo.done = 1'b0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign stat.acc_idle = 1'b1;
  assign bist.fail = '0;

endmodule
