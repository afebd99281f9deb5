// Afterglow recursion over the orbit, with the pedestal of the empty bunches.
module ulm_afterglow (
    input  logic clk,
    input  logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_job_if.ag job,
    ulm_coef_if.client coef,
    ulm_slot_if.client slot,
    ulm_err_if.src err,
    ulm_stat_if.ag stat
);

  assign job.busy = 1'b0;
  assign job.done = 1'b0;
  assign job.pedestal = '0;
  assign coef.req = 1'b0;
  assign coef.addr = '0;
  assign slot.req = 1'b0;
  assign slot.we = 1'b0;
  assign slot.slot = '0;
  assign slot.addr = '0;
  assign slot.wdata = '0;
  assign slot.wflag = 1'b0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign stat.ag_idle = 1'b1;

endmodule
