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

  localparam int PROD_W = MUC_W + CLS_N_W + 1;
  localparam int TOTAL_W = CLS_N_W + 2;
  localparam int SUM_W = PROD_W + 2;
  localparam int RECIP_W = 17;
  localparam int CHUNK_W = 5;
  localparam int NUM_CHUNKS = 4;
  localparam int PART_W = SUM_W + CHUNK_W + 1;
  localparam int SCALED_W = SUM_W + RECIP_W + 1;
  localparam logic signed [Y_W:0] MUC_MAX = (Y_W + 1)'((1 <<< (MUC_W - 1)) - 1);
  localparam logic signed [Y_W:0] MUC_MIN = -(Y_W + 1)'(1 <<< (MUC_W - 1));
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'((1 <<< (MUC_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] SCALED_MIN = -SCALED_W'(1 <<< (MUC_W - 1));
  localparam logic signed [SCALED_W-1:0] HALF = SCALED_W'(1) <<< 15;

  // Same table as raw mu. Only a corrupted word counts more than 32 groups.
  function automatic logic [RECIP_W-1:0] reciprocal(input logic [TOTAL_W-1:0] total);
    logic [RECIP_W-1:0] value;
    case (total)
      8'd1: value = 17'd65536;
      8'd2: value = 17'd32768;
      8'd3: value = 17'd21845;
      8'd4: value = 17'd16384;
      8'd5: value = 17'd13107;
      8'd6: value = 17'd10923;
      8'd7: value = 17'd9362;
      8'd8: value = 17'd8192;
      8'd9: value = 17'd7282;
      8'd10: value = 17'd6554;
      8'd11: value = 17'd5958;
      8'd12: value = 17'd5461;
      8'd13: value = 17'd5041;
      8'd14: value = 17'd4681;
      8'd15: value = 17'd4369;
      8'd16: value = 17'd4096;
      8'd17: value = 17'd3855;
      8'd18: value = 17'd3641;
      8'd19: value = 17'd3449;
      8'd20: value = 17'd3277;
      8'd21: value = 17'd3121;
      8'd22: value = 17'd2979;
      8'd23: value = 17'd2849;
      8'd24: value = 17'd2731;
      8'd25: value = 17'd2621;
      8'd26: value = 17'd2521;
      8'd27: value = 17'd2427;
      8'd28: value = 17'd2341;
      8'd29: value = 17'd2260;
      8'd30: value = 17'd2185;
      8'd31: value = 17'd2114;
      8'd0: value = 17'd0;
      default: value = 17'd2048;
    endcase
    return value;
  endfunction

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
  logic [MUC_W-1:0] c_q[NUM_TEMPLATES];
  logic [NUM_TEMPLATES-1:0][CLS_N_W-1:0] n_q;
  logic dbe_q;
  logic n_parity_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        logic signed [Y_W:0] half;
        half = ((Y_W + 1)'(y[t]) + (Y_W + 1)'(1)) >>> 1;
        c_q[t] <= (half > MUC_MAX) ? MUC_W'(MUC_MAX) :
                  (half < MUC_MIN) ? MUC_W'(MUC_MIN) : MUC_W'(half);
      end
      n_q <= n;
      dbe_q <= dbe;
      n_parity_q <= n_parity;
    end
  end

  // WEIGHT
  logic signed [PROD_W-1:0] prod_q[NUM_TEMPLATES];
  logic [TOTAL_W-1:0] total_q;
  carry_t weight_carry_q;
  logic [NUM_TEMPLATES-1:0] used;
  logic [MUC_W-1:0] single_value;
  logic [2:0] used_count;

  always_comb begin
    used_count = '0;
    single_value = c_q[0];
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      used[t] = n_q[t] != '0;
      used_count = used_count + 3'(used[t]);
      if (used[t]) single_value = c_q[t];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        prod_q[t] <= PROD_W'($signed(c_q[t]) * $signed({1'b0, n_q[t]}));
      end
      total_q <= TOTAL_W'(n_q[0]) + TOTAL_W'(n_q[1]) + TOTAL_W'(n_q[2]) + TOTAL_W'(n_q[3]);
      weight_carry_q <= '{
          bypass: (used_count == 3'd1) ? single_value : c_q[0],
          use_bypass: used_count <= 3'd1,
          took: (used == '0) ? NUM_TEMPLATES'(1) : used,
          dbe: dbe_q,
          error: ^{n_parity_q, dbe_q, n_q}
      };
    end
  end

  // SUM
  logic signed [SUM_W-1:0] sum_q;
  logic [RECIP_W-1:0] recip_q;
  carry_t sum_carry_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      sum_q <= SUM_W'(prod_q[0]) + SUM_W'(prod_q[1]) + SUM_W'(prod_q[2]) + SUM_W'(prod_q[3]);
      recip_q <= reciprocal(total_q);
      sum_carry_q <= weight_carry_q;
    end
  end

  // SCALE
  // The product with the reciprocal is split by 5-bit slices of the reciprocal, because a 6-bit
  // slice missed the clock, and the slices are added up in the next stage.
  logic signed [PART_W-1:0] part_q[NUM_CHUNKS];
  carry_t scale_carry_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int i = 0; i < NUM_CHUNKS; i++) begin
        logic [CHUNK_W-1:0] chunk;
        chunk = CHUNK_W'(({1'b0, recip_q} >> (i * CHUNK_W)));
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
