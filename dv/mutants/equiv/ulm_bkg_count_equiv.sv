// Background counters with their interfaces opened up for an equivalence proof.
module ulm_bkg_count_equiv
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  ulm_ctx_if ctx ();
  ulm_cfg_if cfg ();
  ulm_bkg_if in ();
  ulm_brdo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();

  ulm_bkg_count dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx),
      .cfg  (cfg),
      .in   (in),
      .rdo  (rdo),
      .err  (err),
      .stat (stat)
  );

endmodule
