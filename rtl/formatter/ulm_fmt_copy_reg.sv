// Second register of a checked value, kept apart so that synthesis cannot merge it with the first.
(* keep_hierarchy = "yes" *)
module ulm_fmt_copy_reg #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             clear,
    input  logic             load,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  (* keep = "yes" *) logic [WIDTH-1:0] state;

  always_ff @(posedge clk) begin
    if (clear) state <= '0;
    else if (load) state <= d;
  end

  assign q = state;

endmodule
