// Pipelined natural log of one zero count per cycle, giving mu in unsigned Q4.12.
module ulm_mu_log
  import ulm_pkg::*;
  import ulm_mu_log_table_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [NSIZE_W-1:0] in_nsize,   // n, with N = 2^n orbits
    input  logic [   ZC_W-1:0] in_n0,
    input  logic [  TAG_W-1:0] in_tag,
    output logic               out_valid,
    output logic [   MU_W-1:0] out_mu,
    output logic [  TAG_W-1:0] out_tag
);

  localparam int STAGES = 6;
  localparam int EXP_W = $clog2(ZC_W);  // 0..12
  localparam int FRAC_W = 4;
  localparam int MANT_W = ZC_W;  // normalized, top bit set
  localparam int LOGSUM_W = 21;  // up to 12 * LN2_Q16 plus sign
  localparam int DIFF_W = 9;  // T[i+1] - T[i] <= 256
  localparam int UNSIGNED_W = LOGSUM_W - 1;

  // VALID AND TAG PIPELINE
  logic [STAGES-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (int s = 1; s < STAGES; s++) tag_q[s] <= tag_q[s-1];
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];

  // STAGE 1: LEADING ONE
  logic [EXP_W-1:0] leading_one;
  logic [EXP_W-1:0] s1_exp;
  logic [ZC_W-1:0] s1_n0;
  logic [NSIZE_W-1:0] s1_nsize;
  logic s1_zero;

  always_comb begin
    leading_one = '0;
    for (int b = 0; b < ZC_W; b++) if (in_n0[b]) leading_one = EXP_W'(b);
  end

  always_ff @(posedge clk) begin
    s1_exp   <= leading_one;
    s1_n0    <= in_n0;
    s1_nsize <= in_nsize;
    s1_zero  <= (in_n0 == '0);
  end

  // STAGE 2: NORMALIZE
  logic [MANT_W-2:0] mantissa;  // below the leading one
  logic [LOG_INDEX_W-2:0] s2_index;
  logic [FRAC_W-1:0] s2_frac;
  logic [LOGSUM_W-1:0] s2_nlog;
  logic [LOGSUM_W-1:0] s2_elog;
  logic s2_zero;

  assign mantissa = (MANT_W - 1)'(s1_n0 << (EXP_W'(ZC_W - 1) - s1_exp));

  always_ff @(posedge clk) begin
    s2_index <= mantissa[MANT_W-2-:LOG_INDEX_W-1];
    s2_frac  <= mantissa[FRAC_W-1:0];
    s2_nlog  <= LOGSUM_W'(s1_nsize) * LOGSUM_W'(LN2_Q16);
    s2_elog  <= LOGSUM_W'(s1_exp) * LOGSUM_W'(LN2_Q16);
    s2_zero  <= s1_zero;
  end

  // STAGE 3: TABLE
  logic [LOG_VALUE_W-1:0] s3_low;
  logic [LOG_VALUE_W-1:0] s3_high;
  logic [FRAC_W-1:0] s3_frac;
  logic signed [LOGSUM_W-1:0] s3_base;
  logic s3_zero;

  always_ff @(posedge clk) begin
    s3_low  <= log_table({1'b0, s2_index});
    s3_high <= log_table(LOG_INDEX_W'(s2_index) + LOG_INDEX_W'(1));
    s3_frac <= s2_frac;
    s3_base <= $signed(s2_nlog - s2_elog);
    s3_zero <= s2_zero;
  end

  // STAGE 4: INTERPOLATE
  logic [DIFF_W-1:0] step;
  logic [DIFF_W-1:0] interp;
  logic [DIFF_W-1:0] s4_interp;
  logic signed [LOGSUM_W-1:0] s4_base;
  logic s4_zero;

  assign step   = DIFF_W'(s3_high - s3_low);
  assign interp = DIFF_W'(((DIFF_W + FRAC_W)'(step) * s3_frac + (DIFF_W + FRAC_W)'(8)) >> FRAC_W);

  always_ff @(posedge clk) begin
    s4_interp <= interp;
    s4_base   <= s3_base - $signed(LOGSUM_W'(s3_low));
    s4_zero   <= s3_zero;
  end

  // STAGE 5: SUBTRACT AND CLAMP
  logic signed [LOGSUM_W-1:0] distance;
  logic [UNSIGNED_W-1:0] s5_distance;
  logic s5_zero;

  assign distance = s4_base - $signed(LOGSUM_W'(s4_interp));

  always_ff @(posedge clk) begin
    s5_distance <= distance[LOGSUM_W-1] ? '0 : distance[UNSIGNED_W-1:0];
    s5_zero     <= s4_zero;
  end

  // STAGE 6: ROUND
  logic [MU_W-1:0] quotient;

  assign quotient = MU_W'((s5_distance + UNSIGNED_W'(8)) >> 4);

  always_ff @(posedge clk) begin
    out_mu <= s5_zero ? MU_SAT : quotient;
  end

endmodule
