// One-port RAM without logic, whose outputs the proof makes shared inputs.
module ulm_sram_sp #(
    parameter int WORDS = 64,
    parameter int BITS  = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ce,
    input  logic                                   we,
    input  logic               [$clog2(WORDS)-1:0] addr,
    input  logic               [         BITS-1:0] wdata,
    output logic               [         BITS-1:0] rdata,
    input  ulm_pkg::ulm_bist_t                     bist,
    output logic                                   bist_fail
);
endmodule
