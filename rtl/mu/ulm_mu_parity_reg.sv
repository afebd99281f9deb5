// Control register with one even-parity bit, checked in every cycle.
module ulm_mu_parity_reg #(
    parameter int               WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             error
);

  logic parity;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      q      <= RESET;
      parity <= ^RESET;
    end else begin
      q      <= d;
      parity <= ^d;
    end
  end

  assign error = ^{q, parity};

endmodule
