// Bound assertion on the bunch closes of the mu averaging stage.
module ulm_mu_bunch_checker
  import ulm_mu_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [LANES-1:0] closes  // lane carries the last group of a bunch
);

  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(closes))
  else $error("two bunches closed in one cycle");

endmodule
