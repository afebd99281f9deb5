// One copy of a triplicated register, kept as its own module so that synthesis cannot merge copies.
(* keep_hierarchy = "yes" *)
module ulm_tmr_copy #(
    parameter int                WIDTH = 1,
    parameter logic [WIDTH-1:0]  RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  (* keep = "yes" *) logic [WIDTH-1:0] state;

  always_ff @(posedge clk) begin
    if (!rst_n) state <= RESET;
    else state <= d;
  end

  assign q = state;

endmodule
