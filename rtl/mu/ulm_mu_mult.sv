// Unsigned multiplier taking a few bits of the second operand per pipeline stage.
module ulm_mu_mult #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int CHUNK_W = 4,
    parameter int TAG_W = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [    A_W-1:0] in_a,
    input  logic [    B_W-1:0] in_b,
    input  logic [  TAG_W-1:0] in_tag,
    output logic               out_valid,
    output logic [A_W+B_W-1:0] out_product,
    output logic [  TAG_W-1:0] out_tag
);

  localparam int CHUNKS = (B_W + CHUNK_W - 1) / CHUNK_W;
  localparam int STAGES = CHUNKS + 1;
  localparam int PAD_W = CHUNKS * CHUNK_W;
  localparam int P_W = A_W + B_W;
  localparam int A_LOW_W = A_W / 2;
  localparam int A_HIGH_W = A_W - A_LOW_W;
  localparam int LOW_PARTIAL_W = A_LOW_W + CHUNK_W;
  localparam int HIGH_PARTIAL_W = A_HIGH_W + CHUNK_W;

  logic [STAGES-1:0] valid_q;
  logic [A_W-1:0] a_q[STAGES];
  logic [PAD_W-1:0] b_q[STAGES];
  logic [LOW_PARTIAL_W-1:0] low_partial_q[STAGES];  // low half of the first operand
  logic [HIGH_PARTIAL_W-1:0] high_partial_q[STAGES];
  logic [P_W-1:0] sum_q[STAGES];
  logic [TAG_W-1:0] tag_q[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-2:0], in_valid};
  end

  // PARTIAL PRODUCTS AND ACCUMULATE
  // Stage s forms partial product s while it adds partial product s - 1. The multiply and the
  // add of a chunk sit in different cycles to keep each stage short. Each partial product is
  // formed in two halves of the first operand, because the whole one missed the clock on the
  // fan-out of the chunk bits and its long carry chain.
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [  A_W-1:0] a_in;
    logic [PAD_W-1:0] b_in;
    logic [TAG_W-1:0] tag_in;

    if (s == 0) begin : g_first
      assign a_in   = in_a;
      assign b_in   = PAD_W'(in_b);
      assign tag_in = in_tag;
    end else begin : g_next
      // The sum of s partial products is below 2^(A_W + s * CHUNK_W), so its register stops there.
      // Full-width registers would hold constant upper bits that synthesis keeps, and the adder
      // would carry through them.
      localparam int SUM_W = (A_W + s * CHUNK_W < P_W) ? A_W + s * CHUNK_W : P_W;
      logic [  P_W-1:0] sum_in;
      logic [SUM_W-1:0] sum_r;

      assign a_in   = a_q[s-1];
      assign b_in   = b_q[s-1];
      assign tag_in = tag_q[s-1];
      assign sum_in = (s == 1) ? '0 : sum_q[s-1];

      always_ff @(posedge clk) begin
        sum_r <= SUM_W'(sum_in + (P_W'(low_partial_q[s-1]) << ((s - 1) * CHUNK_W)) +
                        (P_W'(high_partial_q[s-1]) << ((s - 1) * CHUNK_W + A_LOW_W)));
      end

      assign sum_q[s] = P_W'(sum_r);
    end

    if (s < CHUNKS) begin : g_partial
      always_ff @(posedge clk) begin
        low_partial_q[s]  <= a_in[A_LOW_W-1:0] * b_in[s*CHUNK_W+:CHUNK_W];
        high_partial_q[s] <= a_in[A_W-1:A_LOW_W] * b_in[s*CHUNK_W+:CHUNK_W];
      end
    end

    always_ff @(posedge clk) begin
      a_q[s]   <= a_in;
      b_q[s]   <= b_in;
      tag_q[s] <= tag_in;
    end
  end

  assign out_valid   = valid_q[STAGES-1];
  assign out_product = sum_q[STAGES-1];
  assign out_tag     = tag_q[STAGES-1];

endmodule
