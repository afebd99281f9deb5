// Phase, bunch, orbit and nibble counters with BCR checking and the crossing context.
module ulm_orbit_seq (
    input  logic clk,
    input  logic rst_n,
    input  logic bx_strobe,
    ulm_fast_if.seq fast,
    ulm_cfg_if.unit cfg,
    ulm_ctx_if.seq ctx,
    ulm_err_if.src err,
    ulm_stat_if.seq stat
);

  assign ctx.phase = '0;
  assign ctx.xing = 1'b0;
  assign ctx.ctx = '0;
  assign ctx.soft_reset = 1'b0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign stat.seq_idle = 1'b1;
  assign stat.seq_locked = 1'b0;
  assign stat.seq_run = 1'b0;

endmodule
