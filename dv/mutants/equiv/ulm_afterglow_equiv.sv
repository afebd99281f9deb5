// Afterglow unit with its interfaces opened up for an equivalence proof.
module ulm_afterglow_equiv (
    input logic clk,
    input logic rst_n
);

  ulm_ctx_if ctx ();
  ulm_cfg_if cfg ();
  ulm_job_if job ();
  ulm_coef_if coef ();
  ulm_slot_if slot ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_rcv_if rcv ();

  ulm_afterglow dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx),
      .cfg  (cfg),
      .job  (job),
      .coef (coef),
      .slot (slot),
      .err  (err),
      .stat (stat),
      .rcv  (rcv)
  );

endmodule
