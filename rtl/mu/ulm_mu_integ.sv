// Per-group mu and hit integrals over the bunches of one nibble.
module ulm_mu_integ
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  ulm_mu_result_t                             in_result   [LANES],
    output logic           [NUM_GROUPS-1:0][INT_W-1:0] mu_integral,
    output logic           [NUM_GROUPS-1:0][INT_W-1:0] hit_integral
);

  // LANE SELECT
  // Each group takes the value of the lane that carries it, which avoids a group-indexed read
  // of the integrals. Lanes in one cycle carry distinct groups.
  logic [LANES-1:0] counts;
  logic [NUM_GROUPS-1:0] group_counts;
  logic [NUM_GROUPS-1:0][MU_W-1:0] mu_add;
  logic [NUM_GROUPS-1:0][HS_W-1:0] hs_add;
  logic [NUM_GROUPS-1:0] add_valid;
  logic [NUM_GROUPS-1:0][MU_W-1:0] mu_add_q;
  logic [NUM_GROUPS-1:0][HS_W-1:0] hs_add_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) counts[l] = in_result[l].valid && !in_result[l].side.excluded;
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_counts[g] = 1'b0;
      mu_add[g] = '0;
      hs_add[g] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (counts[l] && in_result[l].side.group == GROUP_W'(g)) begin
          group_counts[g] = 1'b1;
          mu_add[g] = mu_add[g] | in_result[l].mu;
          hs_add[g] = hs_add[g] | in_result[l].side.hs;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) add_valid <= '0;
    else add_valid <= group_counts;
  end

  always_ff @(posedge clk) begin
    mu_add_q <= mu_add;
    hs_add_q <= hs_add;
  end

  // ACCUMULATE
  // Synthesis builds ripple adders. Each integral is therefore kept as a low part that takes
  // the lane value and a high part that takes the low part's carry one cycle later. The
  // outputs are exact two cycles after the lanes go idle, well before the integrals are read.
  localparam int LOW_W = HS_W + 1;
  localparam int HIGH_W = INT_W - LOW_W;

  logic [NUM_GROUPS-1:0][LOW_W-1:0] mu_low;
  logic [NUM_GROUPS-1:0][HIGH_W-1:0] mu_high;
  logic [NUM_GROUPS-1:0] mu_carry;
  logic [NUM_GROUPS-1:0][LOW_W-1:0] hit_low;
  logic [NUM_GROUPS-1:0][HIGH_W-1:0] hit_high;
  logic [NUM_GROUPS-1:0] hit_carry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mu_low    <= '0;
      mu_high   <= '0;
      mu_carry  <= '0;
      hit_low   <= '0;
      hit_high  <= '0;
      hit_carry <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        mu_high[g]  <= mu_high[g] + HIGH_W'(mu_carry[g]);
        hit_high[g] <= hit_high[g] + HIGH_W'(hit_carry[g]);
        if (add_valid[g]) begin
          {mu_carry[g], mu_low[g]}   <= (LOW_W + 1)'(mu_low[g]) + (LOW_W + 1)'(mu_add_q[g]);
          {hit_carry[g], hit_low[g]} <= (LOW_W + 1)'(hit_low[g]) + (LOW_W + 1)'(hs_add_q[g]);
        end else begin
          mu_carry[g]  <= 1'b0;
          hit_carry[g] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      mu_integral[g]  = {mu_high[g], mu_low[g]};
      hit_integral[g] = {hit_high[g], hit_low[g]};
    end
  end

endmodule
