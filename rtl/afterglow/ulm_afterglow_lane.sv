// One multiply-accumulate lane of the afterglow recursion.
module ulm_afterglow_lane
  import ulm_pkg::*;
  import ulm_afterglow_pkg::*;
#(
    parameter int                      RING_DEPTH = 32,
    parameter int                      RING_W     = 5,
    parameter int                      ACC_W      = 44,
    parameter int                      LOW_W      = 22,
    parameter logic signed [ACC_W-1:0] ACC_INIT   = '0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic                          clear,                      // job start
    input  logic                          load,
    input  logic        [     RING_W-1:0] load_pos,
    input  logic        [        H_W-1:0] load_value,
    input  logic        [     RING_W-1:0] ring_last,                  // step length minus one
    input  logic                          issue,
    input  logic        [     RING_W-1:0] group,
    input  logic signed [        Y_W-1:0] taps         [RING_DEPTH],
    input  logic        [ RING_DEPTH-1:0] taps_parity,
    input  logic                          operand_valid,
    input  logic                          part_valid,                 // partial products valid
    input  logic                          part_first,
    output logic        [      LOW_W-1:0] acc_low,
    output logic        [ACC_W-LOW_W-1:0] acc_high,                   // one cycle behind acc_low
    output logic                          coef_error,
    output logic                          tap_error,
    output logic        [            3:0] flags,                      // for the lane compare
    output residue_t                      acc_residue                 // expected, modulo 3
);

  localparam int NUM_PARTS = 4;
  localparam int Y_PART_W = Y_W / NUM_PARTS;  // slice of y, the top one signed
  localparam int NUM_BYTES = 2;
  localparam int BYTE_W = H_W / NUM_BYTES;  // slice of the coefficient
  localparam int PART_W = BYTE_W + Y_PART_W + 1;
  localparam int PROD_W = H_W + Y_W + 1;
  localparam int HIGH_W = ACC_W - LOW_W;
  localparam logic [LOW_W-1:0] INIT_LOW = ACC_INIT[LOW_W-1:0];
  localparam logic [HIGH_W-1:0] INIT_HIGH = ACC_INIT[ACC_W-1:LOW_W];
  localparam residue_t INIT_RESIDUE = residue_signed(
      RESIDUE_IN_W'($unsigned(ACC_INIT)), ACC_INIT[ACC_W-1]
  );

  logic [H_W:0] ring_q[RING_DEPTH];  // parity on top
  logic [H_W-1:0] coef_q;
  logic signed [Y_W-1:0] y_q;  // operand of the low coefficient byte
  logic signed [Y_W-1:0] y_upper_q;  // operand of the high coefficient byte
  residue_t coef_residue;
  residue_t y_residue;
  logic signed [PART_W-1:0] top_part_q[NUM_BYTES];  // signed top slice of y
  logic [PART_W-2:0] low_part_q[NUM_BYTES][NUM_PARTS-1];  // unsigned slices, kept without a constant sign bit
  logic signed [PROD_W-1:0] prod_sum;
  logic signed [PROD_W-1:0] prod_q;
  logic [LOW_W:0] low_sum;
  logic carry_q;
  logic [HIGH_W-1:0] prod_high_q;
  residue_t part_residue_q;
  residue_t prod_residue_q;

  // Every lane keeps its own accumulate flags, because one shared copy
  // drives too many select and enable inputs to make the clock.
  (* keep = "yes" *) logic acc_en_q;
  (* keep = "yes" *) logic acc_first_q;
  (* keep = "yes" *) logic high_en_q;
  (* keep = "yes" *) logic high_first_q;

  // COEFFICIENT RING
  for (genvar i = 0; i < RING_DEPTH; i++) begin : g_ring
    logic [H_W:0] next;

    if (i == RING_DEPTH - 1) begin : g_tail
      assign next = ring_q[0];
    end else begin : g_body
      assign next = (ring_last == RING_W'(i)) ? ring_q[0] : ring_q[i+1];
    end

    always_ff @(posedge clk) begin
      if (clear) begin
        ring_q[i] <= '0;
      end else if (load && load_pos == RING_W'(i)) begin
        ring_q[i] <= {^load_value, load_value};
      end else if (issue) begin
        ring_q[i] <= next;
      end
    end
  end

  // OPERANDS
  always_ff @(posedge clk) begin
    if (issue) begin
      coef_q <= ring_q[0][H_W-1:0];
      y_q <= taps[group];
      y_upper_q <= taps[group];
    end
  end

  // OPERAND CHECK
  // The checks work on copies of the operands, because the extra load on the
  // operand registers made the partial products miss the clock. The copies
  // are checked one cycle after they are taken, beside the multiply.
  (* keep = "yes" *)logic [H_W:0] coef_check_q;
  (* keep = "yes" *)logic [Y_W:0] tap_check_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      coef_check_q <= ring_q[0];
      tap_check_q  <= {taps_parity[group], taps[group]};
    end
  end

  // The operands themselves are taken once more in the cycle of the multiply,
  // with the parity bits that came with them, and checked one cycle later. A
  // flop input is the least load that can be put on them, and the residue
  // check alone misses an upset when the other operand is a multiple of 3.
  // Both copies of y are checked against the one parity bit.
  logic coef_parity_q;
  logic y_parity_q;
  (* keep = "yes" *) logic [H_W:0] coef_used_q;
  (* keep = "yes" *) logic [Y_W:0] y_used_q;
  (* keep = "yes" *) logic [Y_W:0] y_upper_used_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      coef_parity_q <= ring_q[0][H_W];
      y_parity_q <= taps_parity[group];
    end
  end

  always_ff @(posedge clk) begin
    coef_used_q <= {coef_parity_q, coef_q};
    y_used_q <= {y_parity_q, y_q};
    y_upper_used_q <= {y_parity_q, y_upper_q};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      coef_error <= 1'b0;
      tap_error  <= 1'b0;
    end else begin
      coef_error <= (operand_valid && (^coef_check_q)) || (part_valid && (^coef_used_q));
      tap_error  <= (operand_valid && (^tap_check_q)) ||
          (part_valid && ((^y_used_q) || (^y_upper_used_q)));
    end
  end

  // PARTIAL PRODUCTS
  // The 16 x 20 product is split into eight 8 x 5 parts, by byte of the
  // coefficient and by 5-bit slice of y, because a 16 x 5 part missed the
  // clock on the fan-out of the y bits. Each coefficient byte has its own
  // copy of y for the same reason.
  logic signed [Y_W-1:0] y_byte[NUM_BYTES];

  assign y_byte[0] = y_q;
  assign y_byte[1] = y_upper_q;

  for (genvar c = 0; c < NUM_BYTES; c++) begin : g_byte
    logic [BYTE_W-1:0] coef_byte;

    assign coef_byte = coef_q[c*BYTE_W+:BYTE_W];

    always_ff @(posedge clk) begin
      top_part_q[c] <=
          PART_W'($signed({1'b0, coef_byte}) * $signed(y_byte[c][Y_W-1:(NUM_PARTS-1)*Y_PART_W]));
    end

    for (genvar p = 0; p < NUM_PARTS - 1; p++) begin : g_part
      always_ff @(posedge clk) begin
        low_part_q[c][p] <= (PART_W - 1)'(coef_byte) * (PART_W - 1)'(y_byte[c][p*Y_PART_W+:Y_PART_W]);
      end
    end
  end

  // The unsigned parts are zero-extended, so the sum keeps the signed value of the product
  always_comb begin
    prod_sum = '0;
    for (int c = 0; c < NUM_BYTES; c++) begin
      prod_sum = prod_sum + (PROD_W'(top_part_q[c]) <<< ((NUM_PARTS - 1) * Y_PART_W + c * BYTE_W));
      for (int p = 0; p < NUM_PARTS - 1; p++) begin
        prod_sum = prod_sum + (PROD_W'(low_part_q[c][p]) << (p * Y_PART_W + c * BYTE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    prod_q <= prod_sum;
  end

  // ACCUMULATE FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      acc_en_q     <= 1'b0;
      acc_first_q  <= 1'b0;
      high_en_q    <= 1'b0;
      high_first_q <= 1'b0;
    end else begin
      acc_en_q     <= part_valid;
      acc_first_q  <= part_valid && part_first;
      high_en_q    <= acc_en_q;
      high_first_q <= acc_first_q;
    end
  end

  assign flags = {acc_en_q, acc_first_q, high_en_q, high_first_q};

  // EXPECTED RESIDUE
  // The residue of every product is formed from the operand copies and follows
  // the product down the pipeline. The datapath compares the sum of the lanes
  // with it, which catches an upset in any partial product or accumulator.
  assign coef_residue = residue_unsigned(RESIDUE_IN_W'(coef_check_q[H_W-1:0]));
  assign y_residue = residue_signed(RESIDUE_IN_W'(tap_check_q[Y_W-1:0]), tap_check_q[Y_W-1]);

  always_ff @(posedge clk) begin
    part_residue_q <= residue_mul(coef_residue, y_residue);
    prod_residue_q <= part_residue_q;
    if (acc_en_q) begin
      acc_residue <= residue_add(acc_first_q ? INIT_RESIDUE : acc_residue, prod_residue_q);
    end
  end

  // ACCUMULATE
  // The accumulator is split in two halves with the carry registered between
  // them, and the high half adds one cycle later.
  assign low_sum = (LOW_W + 1)'(acc_first_q ? INIT_LOW : acc_low) + (LOW_W + 1)'(prod_q[LOW_W-1:0]);

  always_ff @(posedge clk) begin
    if (acc_en_q) begin
      acc_low <= low_sum[LOW_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    carry_q <= low_sum[LOW_W];
    prod_high_q <= HIGH_W'(ACC_W'(prod_q) >>> LOW_W);
  end

  always_ff @(posedge clk) begin
    if (high_en_q) begin
      acc_high <= (high_first_q ? INIT_HIGH : acc_high) + prod_high_q + HIGH_W'(carry_q);
    end
  end

endmodule
