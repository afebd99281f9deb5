// Triplicated register without logic, whose outputs the proof makes shared inputs.
module ulm_tmr_reg #(
    parameter int               WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] q,
    output logic             mismatch
);
endmodule
