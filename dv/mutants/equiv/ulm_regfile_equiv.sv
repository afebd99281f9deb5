// Register file with its interfaces opened up for an equivalence proof.
module ulm_regfile_equiv (
    input logic clk,
    input logic rst_n
);

  ulm_reg_if reg_bus ();
  ulm_cfg_if cfg ();
  ulm_coef_if coef_mu ();
  ulm_coef_if coef_ag ();
  ulm_stat_if stat ();
  ulm_bist_if #(.NUM_RAMS(3)) bist ();

  ulm_regfile dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .reg_bus(reg_bus),
      .cfg    (cfg),
      .coef_mu(coef_mu),
      .coef_ag(coef_ag),
      .stat   (stat),
      .bist   (bist)
  );

endmodule
