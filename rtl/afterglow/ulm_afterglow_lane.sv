// One multiply-accumulate lane of the afterglow recursion.
module ulm_afterglow_lane
  import ulm_pkg::*;
#(
    parameter int                      RING_DEPTH = 32,
    parameter int                      RING_W     = 5,
    parameter int                      ACC_W      = 44,
    parameter logic signed [ACC_W-1:0] ACC_INIT   = '0
) (
    input  logic                     clk,
    input  logic                     clear,                   // job start
    input  logic                     load,
    input  logic        [RING_W-1:0] load_pos,
    input  logic        [   H_W-1:0] load_value,
    input  logic        [RING_W-1:0] ring_last,               // step length minus one
    input  logic                     issue,
    input  logic        [RING_W-1:0] group,
    input  logic signed [   Y_W-1:0] taps      [RING_DEPTH],
    input  logic                     acc_en,
    input  logic                     acc_first,
    output logic signed [ ACC_W-1:0] acc
);

  localparam int Y_LOW_W = Y_W / 2;  // low part of y, unsigned
  localparam int PART_W = H_W + Y_LOW_W + 1;
  localparam int PROD_W = H_W + Y_W + 1;

  logic [H_W-1:0] ring_q[RING_DEPTH];
  logic [H_W-1:0] coef_q;
  logic signed [Y_W-1:0] y_q;
  logic signed [PART_W-1:0] part_low_q;
  logic signed [PART_W-1:0] part_high_q;
  logic signed [PROD_W-1:0] prod_q;

  // COEFFICIENT RING
  for (genvar i = 0; i < RING_DEPTH; i++) begin : g_ring
    logic [H_W-1:0] next;

    if (i == RING_DEPTH - 1) begin : g_tail
      assign next = ring_q[0];
    end else begin : g_body
      assign next = (ring_last == RING_W'(i)) ? ring_q[0] : ring_q[i+1];
    end

    always_ff @(posedge clk) begin
      if (clear) begin
        ring_q[i] <= '0;
      end else if (load && load_pos == RING_W'(i)) begin
        ring_q[i] <= load_value;
      end else if (issue) begin
        ring_q[i] <= next;
      end
    end
  end

  // OPERANDS
  always_ff @(posedge clk) begin
    if (issue) begin
      coef_q <= ring_q[0];
      y_q <= taps[group];
    end
  end

  // PARTIAL PRODUCTS
  // The 16 x 20 product is split at bit 10 of y, so each half is a 16 x 10
  // multiply that fits one cycle at the slow corner.
  always_ff @(posedge clk) begin
    part_low_q  <= PART_W'($signed({1'b0, coef_q}) * $signed({1'b0, y_q[Y_LOW_W-1:0]}));
    part_high_q <= PART_W'($signed({1'b0, coef_q}) * $signed(y_q[Y_W-1:Y_LOW_W]));
  end

  always_ff @(posedge clk) begin
    prod_q <= (PROD_W'(part_high_q) <<< Y_LOW_W) + PROD_W'(part_low_q);
  end

  // ACCUMULATE
  always_ff @(posedge clk) begin
    if (acc_en) begin
      acc <= (acc_first ? ACC_INIT : acc) + ACC_W'(prod_q);
    end
  end

endmodule
