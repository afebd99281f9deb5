// Second register of the integral output, kept as its own module so that synthesis cannot merge it.
(* keep_hierarchy = "yes" *)
module ulm_mu_check_reg #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  (* keep = "yes" *) logic [WIDTH-1:0] state;

  always_ff @(posedge clk) begin
    if (!rst_n) state <= '0;
    else state <= d;
  end

  assign q = state;

endmodule
