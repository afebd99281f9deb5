// Combination of the four series values into corrected mu, kept whole so that its two copies stay apart.
(* keep_hierarchy = "yes" *)
module ulm_afterglow_combine
  import ulm_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         reset,
    input  logic                                         in_valid,
    input  logic signed [                       Y_W-1:0] y        [NUM_TEMPLATES],
    input  logic        [NUM_TEMPLATES-1:0][CLS_N_W-1:0] n,
    input  logic                                         dbe,                      // class word uncorrectable
    input  logic                                         n_parity,                 // over n and dbe
    output logic        [                           5:0] stages,                   // valid of every stage
    output logic                                         out_valid,
    output logic        [                     MUC_W-1:0] muc,
    output logic        [             NUM_TEMPLATES-1:0] took,                     // series the value took
    output logic                                         out_dbe,
    output logic                                         n_error
);

  // A good class word counts at most 32 groups, so the weighted sum lies within 2^20 and, with two
  // classes or more, the reciprocal is at most 2^15. Only an uncorrectable word, whose bunch goes out
  // untrusted, can exceed these widths.
  localparam int PROD_W = MUC_W + CLS_N_W + 1;
  localparam int TOTAL_W = CLS_N_W + 2;
  localparam int SUM_W = MUC_W + CLS_N_W;
  localparam int SCALE_W = 16;
  localparam int CHUNK_W = 4;
  localparam int NUM_CHUNKS = SCALE_W / CHUNK_W;
  localparam int PART_W = SUM_W + CHUNK_W + 1;
  localparam int SCALED_W = SUM_W + SCALE_W + 1;
  localparam logic signed [Y_W:0] MUC_MAX = (Y_W + 1)'((1 <<< (MUC_W - 1)) - 1);
  localparam logic signed [Y_W:0] MUC_MIN = -(Y_W + 1)'(1 <<< (MUC_W - 1));
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'((1 <<< (MUC_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] SCALED_MIN = -SCALED_W'(1 <<< (MUC_W - 1));
  localparam logic signed [SCALED_W-1:0] HALF = SCALED_W'(1) <<< 15;

  typedef struct packed {
    logic [MUC_W-1:0] bypass;  // value of a bunch with one class or none
    logic use_bypass;
    logic [NUM_TEMPLATES-1:0] took;
    logic dbe;
    logic error;
  } carry_t;

  logic [5:0] valid_q;

  // PIPELINE FLAGS
  always_ff @(posedge clk) begin
    if (reset) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:0], in_valid};
    end
  end

  assign stages = valid_q;
  assign out_valid = valid_q[5];

  // ROUND
  // The class counts are also summed and tested here, so that the counts' registers drive only the
  // products of the next stage, which missed the clock with the extra load.
  logic [MUC_W-1:0] c_q[NUM_TEMPLATES];
  logic [NUM_TEMPLATES-1:0][CLS_N_W-1:0] n_q;
  logic [NUM_TEMPLATES-1:0] used_q;
  logic [2:0] used_count_q;
  logic [TOTAL_W-1:0] count_q;
  logic dbe_q;
  logic n_parity_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        logic signed [Y_W:0] half;
        half = ((Y_W + 1)'(y[t]) + (Y_W + 1)'(1)) >>> 1;
        c_q[t] <= (half > MUC_MAX) ? MUC_W'(MUC_MAX) :
                  (half < MUC_MIN) ? MUC_W'(MUC_MIN) : MUC_W'(half);
        used_q[t] <= n[t] != '0;
      end
      used_count_q <= 3'(n[0] != '0) + 3'(n[1] != '0) + 3'(n[2] != '0) + 3'(n[3] != '0);
      count_q <= TOTAL_W'(n[0]) + TOTAL_W'(n[1]) + TOTAL_W'(n[2]) + TOTAL_W'(n[3]);
      n_q <= n;
      dbe_q <= dbe;
      n_parity_q <= n_parity;
    end
  end

  // WEIGHT
  // A good word counts at most 32 groups, so a count with bit 5 set is 32 and its product a shift.
  logic signed [PROD_W-1:0] prod_q[NUM_TEMPLATES];
  logic [TOTAL_W-1:0] total_q;
  carry_t weight_carry_q;
  logic [MUC_W-1:0] single_value;

  always_comb begin
    single_value = c_q[0];
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      if (used_q[t]) single_value = c_q[t];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        if (n_q[t][CLS_N_W-1]) prod_q[t] <= PROD_W'($signed(c_q[t])) <<< (CLS_N_W - 1);
        else prod_q[t] <= PROD_W'($signed(c_q[t]) * $signed({1'b0, n_q[t][CLS_N_W-2:0]}));
      end
      total_q <= count_q;
      weight_carry_q <= '{
          bypass: (used_count_q == 3'd1) ? single_value : c_q[0],
          use_bypass: used_count_q <= 3'd1,
          took: (used_q == '0) ? NUM_TEMPLATES'(1) : used_q,
          dbe: dbe_q,
          error: ^{n_parity_q, dbe_q, n_q}
      };
    end
  end

  // SUM
  logic signed [SUM_W-1:0] sum_q;
  logic [SCALE_W-1:0] recip_q;  // a total of one takes the bypass, so bit 16 of the table is not kept
  carry_t sum_carry_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      sum_q <= SUM_W'(prod_q[0]) + SUM_W'(prod_q[1]) + SUM_W'(prod_q[2]) + SUM_W'(prod_q[3]);
      // Only a corrupted word counts more than 32 groups, and it takes the reciprocal of 32.
      recip_q <= SCALE_W'(group_reciprocal((total_q > TOTAL_W'(32)) ? CLS_N_W'(32)
                                                                     : CLS_N_W'(total_q)));
      sum_carry_q <= weight_carry_q;
    end
  end

  // SCALE
  // The product with the reciprocal is split by 4-bit slices of the reciprocal, because 5-bit slices
  // missed the clock at 256 slots, and the slices are added up in the next stage.
  logic signed [PART_W-1:0] part_q[NUM_CHUNKS];
  carry_t scale_carry_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int i = 0; i < NUM_CHUNKS; i++) begin
        logic [CHUNK_W-1:0] chunk;
        chunk = recip_q[i*CHUNK_W+:CHUNK_W];
        part_q[i] <= PART_W'(sum_q * $signed({1'b0, chunk}));
      end
      scale_carry_q <= sum_carry_q;
    end
  end

  // ADD
  logic signed [SCALED_W-1:0] scaled_q;
  carry_t add_carry_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      scaled_q <= SCALED_W'(part_q[0]) + (SCALED_W'(part_q[1]) <<< CHUNK_W) +
                  (SCALED_W'(part_q[2]) <<< (2 * CHUNK_W)) + (SCALED_W'(part_q[3]) <<< (3 * CHUNK_W)) +
                  HALF;
      add_carry_q <= scale_carry_q;
    end
  end

  // ROUND AND SELECT
  logic signed [SCALED_W-1:0] mean;
  logic [NUM_TEMPLATES-1:0] took_q;
  logic dbe_out_q;
  logic error_q;

  assign mean = scaled_q >>> 16;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      if (add_carry_q.use_bypass) begin
        muc <= add_carry_q.bypass;
      end else begin
        muc <= (mean > SCALED_MAX) ? MUC_W'(SCALED_MAX) :
               (mean < SCALED_MIN) ? MUC_W'(SCALED_MIN) : MUC_W'(mean);
      end
      took_q <= add_carry_q.took;
      dbe_out_q <= add_carry_q.dbe;
      error_q <= add_carry_q.error;
    end
  end

  assign took = took_q;
  assign out_dbe = dbe_out_q;
  assign n_error = error_q;

endmodule
