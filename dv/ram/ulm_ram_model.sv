// Behavioural one-port macro core with a bit-flip hook for the testbench.
module ulm_ram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

  // BIT-FLIP HOOKS
  task automatic flip(input logic [$clog2(DEPTH)-1:0] addr,
                      input logic [$clog2(WIDTH)-1:0] bit_idx);
    mem[addr][bit_idx] = ~mem[addr][bit_idx];
  endtask

  function automatic logic [WIDTH-1:0] peek(input logic [$clog2(DEPTH)-1:0] addr);
    return mem[addr];
  endfunction

endmodule
