// History window, four MAC lanes and the subtract stage of the afterglow recursion.
module ulm_afterglow_datapath
  import ulm_pkg::*;
  import ulm_afterglow_pkg::*;
#(
    parameter int RING_W = 5
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,        // abort, drop the results in flight
    input  logic                     clear,        // job start, history and coefficients to zero
    input  logic                     load,
    input  logic                     load_odd,     // odd coefficient word
    input  logic        [RING_W-1:0] load_pos,
    input  logic        [   H_W-1:0] load_low,
    input  logic        [   H_W-1:0] load_high,
    input  logic        [RING_W-1:0] ring_last,
    input  logic                     issue,
    input  logic                     issue_first,
    input  logic                     issue_last,   // k = 1 term, the step ends
    input  logic        [RING_W-1:0] group,
    input  logic        [  MU_W-1:0] x,            // raw mu of the step being finished
    output logic signed [   Y_W-1:0] y,
    output logic                     y_valid,
    output logic                     coef_error,   // a coefficient failed parity
    output logic                     hist_error,   // a history entry failed parity
    output logic                     pipe_error,   // a stage or lane flag was upset
    output logic                     sum_error     // the step sum disagrees with its residue
);

  localparam int NUM_LANES = 4;
  localparam int RING_DEPTH = K_MAX / NUM_LANES;
  localparam int ACC_W = H_W + Y_W + 8;
  localparam int LOW_W = ACC_W / 2;
  localparam int HIGH_W = ACC_W - LOW_W;
  localparam int ROUND_SHIFT = 16;
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (ROUND_SHIFT - 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic parity;
  } stage_t;

  logic signed [Y_W-1:0] hist_q[K_MAX];  // hist_q[i] holds y[t-1-i]
  logic [K_MAX-1:0] hist_parity_q;
  logic signed [Y_W-1:0] taps[NUM_LANES][RING_DEPTH];
  logic [NUM_LANES-1:0] lane_load;
  logic [H_W-1:0] lane_value[NUM_LANES];

  stage_t operand_q;
  stage_t part_q;
  logic prod_last_q;
  logic acc_done_q;
  logic pair_low_valid_q;
  logic pair_valid_q;
  logic sum_valid_q;
  logic [LOW_W-1:0] acc_low[NUM_LANES];
  logic [HIGH_W-1:0] acc_high[NUM_LANES];
  logic [LOW_W:0] pair_low_sum[2];
  logic [LOW_W-1:0] pair_low_q[2];
  logic [1:0] pair_carry_q;
  logic [HIGH_W-1:0] pair_high_q[2];
  logic [LOW_W:0] sum_low;
  logic [LOW_W-1:0] sum_low_q;
  logic sum_carry_q;
  logic [HIGH_W-1:0] sum_high_q;
  logic signed [ACC_W-1:0] sum_q;

  // CONTROL FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      operand_q <= '0;
      part_q <= '0;
      prod_last_q <= 1'b0;
      acc_done_q <= 1'b0;
      pair_low_valid_q <= 1'b0;
      pair_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
      y_valid <= 1'b0;
    end else begin
      operand_q <= '{
          valid: issue,
          first: issue_first,
          last: issue_last,
          parity: issue ^ issue_first ^ issue_last
      };
      part_q <= operand_q;
      prod_last_q <= part_q.valid && part_q.last;
      acc_done_q <= prod_last_q;
      pair_low_valid_q <= acc_done_q;
      pair_valid_q <= pair_low_valid_q;
      sum_valid_q <= pair_valid_q;
      y_valid <= sum_valid_q;
    end
  end

  // LANES
  logic [RING_DEPTH-1:0] taps_parity[NUM_LANES];
  logic [NUM_LANES-1:0] lane_coef_error;
  logic [NUM_LANES-1:0] lane_tap_error;
  logic [3:0] lane_flags[NUM_LANES];
  residue_t lane_residue[NUM_LANES];

  // Lane j takes the terms with k mod 4 = j. Word 2i holds h[4i+1] and h[4i+2],
  // word 2i+1 holds h[4i+3] and h[4i+4].
  assign lane_load[1]  = load && !load_odd;
  assign lane_load[2]  = load && !load_odd;
  assign lane_load[3]  = load && load_odd;
  assign lane_load[0]  = load && load_odd;
  assign lane_value[1] = load_low;
  assign lane_value[2] = load_high;
  assign lane_value[3] = load_low;
  assign lane_value[0] = load_high;

  for (genvar j = 0; j < NUM_LANES; j++) begin : g_lane
    for (genvar m = 0; m < RING_DEPTH; m++) begin : g_tap
      assign taps[j][m] = hist_q[NUM_LANES*m+(j+NUM_LANES-1)%NUM_LANES];
      assign taps_parity[j][m] = hist_parity_q[NUM_LANES*m+(j+NUM_LANES-1)%NUM_LANES];
    end

    ulm_afterglow_lane #(
        .RING_DEPTH(RING_DEPTH),
        .RING_W    (RING_W),
        .ACC_W     (ACC_W),
        .LOW_W     (LOW_W),
        .ACC_INIT  ((j == 0) ? ROUND_HALF : '0)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .clear        (clear),
        .load         (lane_load[j]),
        .load_pos     (load_pos),
        .load_value   (lane_value[j]),
        .ring_last    (ring_last),
        .issue        (issue),
        .group        (group),
        .taps         (taps[j]),
        .taps_parity  (taps_parity[j]),
        .operand_valid(operand_q.valid),
        .part_valid   (part_q.valid),
        .part_first   (part_q.first),
        .acc_low      (acc_low[j]),
        .acc_high     (acc_high[j]),
        .coef_error   (lane_coef_error[j]),
        .tap_error    (lane_tap_error[j]),
        .flags        (lane_flags[j]),
        .acc_residue  (lane_residue[j])
    );
  end

  // CONTROL CHECKS
  logic lane_mismatch;
  logic stage_error;
  logic newest_error;

  // The four lanes keep equal copies of the accumulate flags, so a copy that
  // differs from lane 0 was upset.
  always_comb begin
    lane_mismatch = 1'b0;
    for (int j = 1; j < NUM_LANES; j++) begin
      lane_mismatch = lane_mismatch || (lane_flags[j] != lane_flags[0]);
    end
  end

  assign stage_error  = (^operand_q) || (^part_q);

  // The newest entry is checked when its result is written as well, because
  // after the last step of a job no tap reads it.
  assign newest_error = y_valid && (^{hist_parity_q[0], hist_q[0]});

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      coef_error <= 1'b0;
      hist_error <= 1'b0;
      pipe_error <= 1'b0;
    end else begin
      coef_error <= |lane_coef_error;
      hist_error <= (|lane_tap_error) || newest_error;
      pipe_error <= lane_mismatch || stage_error;
    end
  end

  // LANE SUM
  // Both adder levels keep the split of the accumulators, so the high half of
  // every sum follows its low half by one cycle.
  for (genvar i = 0; i < 2; i++) begin : g_pair
    assign pair_low_sum[i] = (LOW_W + 1)'(acc_low[2*i]) + (LOW_W + 1)'(acc_low[2*i+1]);

    always_ff @(posedge clk) begin
      if (acc_done_q) begin
        pair_low_q[i]   <= pair_low_sum[i][LOW_W-1:0];
        pair_carry_q[i] <= pair_low_sum[i][LOW_W];
      end
      if (pair_low_valid_q) begin
        pair_high_q[i] <= acc_high[2*i] + acc_high[2*i+1] + HIGH_W'(pair_carry_q[i]);
      end
    end
  end

  assign sum_low = (LOW_W + 1)'(pair_low_q[0]) + (LOW_W + 1)'(pair_low_q[1]);

  always_ff @(posedge clk) begin
    if (pair_low_valid_q) begin
      sum_low_q   <= sum_low[LOW_W-1:0];
      sum_carry_q <= sum_low[LOW_W];
    end
    if (pair_valid_q) begin
      sum_high_q <= pair_high_q[0] + pair_high_q[1] + HIGH_W'(sum_carry_q);
    end
  end

  assign sum_q = {sum_high_q, sum_low_q};

  // SUM CHECK
  residue_t sum_residue_q;

  // The lane residues are final when the accumulators are, and are taken then
  // because the next step starts to accumulate one cycle later.
  always_ff @(posedge clk) begin
    if (acc_done_q) begin
      sum_residue_q <= residue_add(
          residue_add(
              lane_residue[0], lane_residue[1]
          ),
          residue_add(
              lane_residue[2], lane_residue[3])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_error <= 1'b0;
    end else begin
      sum_error <= sum_valid_q &&
          residue_signed(RESIDUE_IN_W'($unsigned(sum_q)), sum_q[ACC_W-1]) != sum_residue_q;
    end
  end

  // SUBTRACT AND SATURATE
  localparam int CORR_W = ACC_W - ROUND_SHIFT;
  localparam int DIFF_W = CORR_W + 2;
  localparam logic signed [DIFF_W-1:0] Y_MAX = DIFF_W'((1 <<< (Y_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] Y_MIN = -DIFF_W'(1 <<< (Y_W - 1));

  logic signed [CORR_W-1:0] corr;
  logic signed [DIFF_W-1:0] diff;
  logic signed [Y_W-1:0] y_next;
  logic y_parity_next;

  assign corr = CORR_W'(sum_q >>> ROUND_SHIFT);
  assign diff = $signed({{(DIFF_W - MU_W) {1'b0}}, x}) - DIFF_W'(corr);

  // The parity of the new entry comes from diff beside the clamp, so it is
  // ready as soon as y_next and does not lengthen the recursion.
  always_comb begin
    if (diff > Y_MAX) begin
      y_next = Y_W'(Y_MAX);
      y_parity_next = ^Y_W'(Y_MAX);
    end else if (diff < Y_MIN) begin
      y_next = Y_W'(Y_MIN);
      y_parity_next = ^Y_W'(Y_MIN);
    end else begin
      y_next = Y_W'(diff);
      y_parity_next = ^diff[Y_W-1:0];
    end
  end

  // HISTORY WINDOW
  // The window shifts when a step ends, and the new y lands in entry 0 seven
  // cycles later. Entry 0 is read only in the last cycle of a step.
  always_ff @(posedge clk) begin
    if (clear) begin
      for (int i = 0; i < K_MAX; i++) begin
        hist_q[i] <= '0;
      end
      hist_parity_q <= '0;
    end else begin
      if (issue && issue_last) begin
        for (int i = 1; i < K_MAX; i++) begin
          hist_q[i] <= hist_q[i-1];
        end
        hist_parity_q[K_MAX-1:1] <= hist_parity_q[K_MAX-2:0];
      end
      if (sum_valid_q) begin
        hist_q[0] <= y_next;
        hist_parity_q[0] <= y_parity_next;
      end
    end
  end

  assign y = hist_q[0];

endmodule
