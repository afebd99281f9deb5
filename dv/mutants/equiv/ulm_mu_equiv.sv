// Mu unit with its interfaces opened up for an equivalence proof.
module ulm_mu_equiv (
    input logic clk,
    input logic rst_n
);

  ulm_ctx_if ctx ();
  ulm_cfg_if cfg ();
  ulm_rdo_if rdo ();
  ulm_coef_if coef ();
  ulm_fill_if fill ();
  ulm_slot_if slot ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_rcv_if rcv ();

  ulm_mu dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx),
      .cfg  (cfg),
      .rdo  (rdo),
      .coef (coef),
      .fill (fill),
      .slot (slot),
      .err  (err),
      .stat (stat),
      .rcv  (rcv)
  );

endmodule
