// Cycles since the last low cycle of rst_n, held at LIMIT, for the assertion checkers.
module ulm_reset_age #(
    parameter int LIMIT = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic [$clog2(LIMIT+1)-1:0] count
);

  // The design keeps its register values through a low cycle of rst_n, so a sampled value can
  // reach back across a short reset. A check whose trigger looks N cycles back starts N cycles
  // after the reset, and an effect that must follow its cause by N cycles is refused in those
  // cycles. Keep the count out of disable conditions, which are read with current values rather
  // than sampled ones.
  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else if (count != ($clog2(LIMIT + 1))'(LIMIT)) count <= count + 1'b1;
  end

endmodule
