// Bound assertions on the mu unit's flip-flop FIFO.
module ulm_mu_fifo_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push,
    input logic pop,
    input logic full,
    input logic empty
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) push |-> !full || pop)
  else $error("FIFO overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop |-> !empty)
  else $error("FIFO underflow");

endmodule
