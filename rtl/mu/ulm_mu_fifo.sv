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
    output logic [$clog2(DEPTH+1)-1:0] level,
    output logic                       error       // pointer or level failed parity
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
  typedef struct packed {
    logic [PTR_W-1:0]   write_ptr;
    logic [PTR_W-1:0]   read_ptr;
    logic [LEVEL_W-1:0] level;
  } control_t;

  control_t control;
  control_t control_next;

  always_comb begin
    control_next = control;
    if (push) control_next.write_ptr = advance(control.write_ptr);
    if (pop) control_next.read_ptr = advance(control.read_ptr);
    control_next.level = control.level + LEVEL_W'(push) - LEVEL_W'(pop);
  end

  ulm_mu_parity_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(flush),
      .d    (control_next),
      .q    (control),
      .error(error)
  );

  assign write_ptr = control.write_ptr;
  assign read_ptr  = control.read_ptr;
  assign level     = control.level;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) store[write_ptr] <= push_data;
  end

  assign head  = store[read_ptr];
  assign empty = (level == '0);
  assign full  = (level == LEVEL_W'(DEPTH));

endmodule
