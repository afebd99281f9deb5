// Group reducer with its interfaces opened up for an equivalence proof.
module ulm_group_reduce_equiv
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  ulm_cfg_if cfg ();
  ulm_pdat_if in ();
  ulm_grp_if out ();
  ulm_aux_if aux ();
  ulm_bkg_if bkg ();

  ulm_group_reduce dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (in),
      .out  (out),
      .aux  (aux),
      .bkg  (bkg)
  );

endmodule
