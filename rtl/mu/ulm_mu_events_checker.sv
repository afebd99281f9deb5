// Bound assertion on the mu unit's event queue fill.
module ulm_mu_events_checker #(
    parameter int DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic [$clog2(DEPTH+1)-1:0] level,
    input logic [$clog2(DEPTH+1)-1:0] pushes,  // events entering this cycle
    input logic                       pop
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (32'(level) + 32'(pushes) - 32'(pop)) <= DEPTH)
  else $error("event queue overflow");

endmodule
