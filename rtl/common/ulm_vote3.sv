// Bitwise two-of-three majority.
module ulm_vote3 #(
    parameter int WIDTH = 1
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic [WIDTH-1:0] c,
    output logic [WIDTH-1:0] y,
    output logic             mismatch
);

  assign y        = (a & b) | (a & c) | (b & c);
  assign mismatch = (a != b) || (a != c);

endmodule
