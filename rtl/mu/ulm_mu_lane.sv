// One log pipeline followed by the group gain.
module ulm_mu_lane
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        in_valid,
    input  logic           [   NSIZE_W-1:0]             nsize,
    input  ulm_mu_value_t                               in_value,
    input  logic           [NUM_GROUPS-1:0][GAIN_W-1:0] gains,
    input  logic           [NUM_GROUPS-1:0]             gain_parity,
    output ulm_mu_result_t                              out_result
);

  localparam int SIDE_W = $bits(ulm_mu_side_t);
  localparam int PRODUCT_W = MU_W + GAIN_W;
  localparam int SCALED_W = PRODUCT_W - GAIN_FRAC;
  localparam logic [PRODUCT_W-1:0] GAIN_HALF = PRODUCT_W'(1) << (GAIN_FRAC - 1);

  // LOG
  ulm_mu_side_t in_side;
  ulm_mu_side_t log_side;
  logic log_valid;
  logic [MU_W-1:0] log_mu;

  assign in_side = '{
          hs: in_value.hs,
          group: in_value.group,
          bunch: in_value.bunch,
          excluded: in_value.excluded,
          last: in_value.last,
          zero: (in_value.zc == '0),
          gain_bad: 1'b0
      };

  ulm_mu_log #(
      .TAG_W(SIDE_W)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_nsize (nsize),
      .in_n0    (in_value.zc),
      .in_tag   (in_side),
      .out_valid(log_valid),
      .out_mu   (log_mu),
      .out_tag  (log_side)
  );

  // GAIN SELECT
  logic select_valid;
  logic [MU_W-1:0] select_mu;
  logic [GAIN_W-1:0] select_gain;
  logic select_parity;
  ulm_mu_side_t select_side;
  ulm_mu_side_t checked_side;

  always_ff @(posedge clk) begin
    if (!rst_n) select_valid <= 1'b0;
    else select_valid <= log_valid;
  end

  always_ff @(posedge clk) begin
    select_mu <= log_mu;
    select_gain <= gains[log_side.group];
    select_parity <= gain_parity[log_side.group];
    select_side <= log_side;
  end

  // GAIN CHECK
  always_comb begin
    checked_side = select_side;
    checked_side.gain_bad = ^{select_gain, select_parity};
  end

  // GAIN
  logic gain_valid;
  logic [PRODUCT_W-1:0] product;
  ulm_mu_side_t gain_side;

  ulm_mu_mult #(
      .A_W    (MU_W),
      .B_W    (GAIN_W),
      .CHUNK_W(4),
      .TAG_W  (SIDE_W)
  ) u_gain (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (select_valid),
      .in_a       (select_mu),
      .in_b       (select_gain),
      .in_tag     (checked_side),
      .out_valid  (gain_valid),
      .out_product(product),
      .out_tag    (gain_side)
  );

  // ROUND AND SATURATE
  logic [SCALED_W-1:0] scaled;
  logic [MU_W-1:0] gained;

  assign scaled = SCALED_W'((product + GAIN_HALF) >> GAIN_FRAC);
  assign gained = (scaled > SCALED_W'(MU_SAT)) ? MU_SAT : MU_W'(scaled);

  always_ff @(posedge clk) begin
    if (!rst_n) out_result.valid <= 1'b0;
    else out_result.valid <= gain_valid;
  end

  // N0 = 0 stays saturated whatever its gain
  always_ff @(posedge clk) begin
    out_result.mu   <= gain_side.zero ? MU_SAT : gained;
    out_result.side <= gain_side;
  end

endmodule
