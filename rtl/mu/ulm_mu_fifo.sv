// Flip-flop FIFO with a level output, flushed synchronously.
module ulm_mu_fifo #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    input  logic                       pop,
    output logic [          WIDTH-1:0] head,
    output logic                       empty,
    output logic                       full,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] store[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      if (push) write_ptr <= advance(write_ptr);
      if (pop) read_ptr <= advance(read_ptr);
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) store[write_ptr] <= push_data;
  end

  assign head  = store[read_ptr];
  assign empty = (level == '0);
  assign full  = (level == LEVEL_W'(DEPTH));

endmodule
