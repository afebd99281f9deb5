// Port receiver with its interfaces opened up for an equivalence proof.
module ulm_port_rx_equiv
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  ulm_ctx_if ctx ();
  ulm_cfg_if cfg ();
  ulm_pdat_if out ();
  ulm_err_if err ();
  ulm_bist_if #(.NUM_RAMS(NUM_PORTS)) bist ();

  ulm_port_rx dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx),
      .cfg  (cfg),
      .out  (out),
      .err  (err),
      .bist (bist)
  );

endmodule
