// Log pipelines, gains, bunch averages, group integrals and stray masking.
module ulm_mu (
    input  logic clk,
    input  logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_rdo_if.dst rdo,
    ulm_coef_if.client coef,
    ulm_fill_if.mu fill,
    ulm_slot_if.client slot,
    ulm_err_if.src err,
    ulm_stat_if.mu stat
);

  assign coef.req = 1'b0;
  assign coef.addr = '0;
  assign fill.claim = 1'b0;
  assign fill.claim_tag = '0;
  assign fill.int_wr = 1'b0;
  assign fill.int_idx = '0;
  assign fill.int_data = '0;
  assign fill.done = 1'b0;
  assign fill.done_slot = '0;
  assign fill.done_mask = '0;
  assign slot.req = 1'b0;
  assign slot.we = 1'b0;
  assign slot.slot = '0;
  assign slot.addr = '0;
  assign slot.wdata = '0;
  assign slot.wflag = 1'b0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign stat.mu_idle = 1'b1;

endmodule
