// Per-group mu and hit integrals over the bunches of one nibble, with parity per part.
module ulm_mu_integ
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [NUM_GROUPS-1:0] check,  // integrals in use, one copy per group
    input ulm_mu_result_t in_result[LANES],
    input logic [NUM_GROUPS-1:0] lane_bad,  // lane copies disagree on a value of the group
    output logic [NUM_GROUPS-1:0][INT_W-1:0] mu_integral,
    output logic [NUM_GROUPS-1:0][INT_W-1:0] hit_integral,
    output logic [NUM_GROUPS-1:0] mu_poison,
    output logic [NUM_GROUPS-1:0] hit_poison,
    output logic event_valid,
    output ulm_mu_parity_field_e event_field,
    output logic [GROUP_W-1:0] event_group,
    output logic [BUNCH_W-1:0] event_bunch
);

  // LANE SELECT
  // Each group takes the value of the lane that carries it, which avoids a group-indexed read
  // of the integrals. Lanes in one cycle carry distinct groups.
  logic [LANES-1:0] counts;
  logic [NUM_GROUPS-1:0] group_counts;
  logic [NUM_GROUPS-1:0][MU_W-1:0] mu_add;
  logic [NUM_GROUPS-1:0][HS_W-1:0] hs_add;
  logic [NUM_GROUPS-1:0] gain_bad;
  logic [NUM_GROUPS-1:0] add_valid;
  logic [NUM_GROUPS-1:0][MU_W-1:0] mu_add_q;
  logic [NUM_GROUPS-1:0][HS_W-1:0] hs_add_q;
  logic [LANES-1:0] lane_parity;
  logic [NUM_GROUPS-1:0] add_parity;
  logic [NUM_GROUPS-1:0] add_parity_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) counts[l] = in_result[l].valid && !in_result[l].side.excluded;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_parity[l] = ^{1'b1, in_result[l].mu, in_result[l].side.hs};
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_counts[g] = 1'b0;
      mu_add[g] = '0;
      hs_add[g] = '0;
      add_parity[g] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (counts[l] && in_result[l].side.group == GROUP_W'(g)) begin
          group_counts[g] = 1'b1;
          mu_add[g] = mu_add[g] | in_result[l].mu;
          hs_add[g] = hs_add[g] | in_result[l].side.hs;
          add_parity[g] = add_parity[g] | lane_parity[l];
        end
      end
    end
  end

  // excluded words read their gain too
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      gain_bad[g] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (in_result[l].valid && in_result[l].side.gain_bad
            && in_result[l].side.group == GROUP_W'(g)) begin
          gain_bad[g] = 1'b1;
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
    add_parity_q <= add_parity;
  end

  // ADDER INPUT CHECK
  // The parity of each lane value travels with it into the adder input and covers its valid bit,
  // so a lost, added or changed addition poisons the group.
  logic [NUM_GROUPS-1:0] add_error;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      add_error[g] = check[g] && ^{add_valid[g], mu_add_q[g], hs_add_q[g], add_parity_q[g]};
    end
  end

  // ACCUMULATE
  // Synthesis builds ripple adders. Each integral is therefore kept as a low part that takes
  // the lane value and a high part that takes the low part's carry one cycle later. The
  // outputs are exact two cycles after the lanes go idle, well before the integrals are read.
  // The pending carry shares the low part's parity bit, because a flipped carry would move
  // the high part without breaking its own parity.
  localparam int LOW_W = HS_W + 1;
  localparam int HIGH_W = INT_W - LOW_W;

  logic [NUM_GROUPS-1:0][LOW_W-1:0] mu_low;
  logic [NUM_GROUPS-1:0][HIGH_W-1:0] mu_high;
  logic [NUM_GROUPS-1:0] mu_carry;
  logic [NUM_GROUPS-1:0][LOW_W-1:0] hit_low;
  logic [NUM_GROUPS-1:0][HIGH_W-1:0] hit_high;
  logic [NUM_GROUPS-1:0] hit_carry;

  logic [NUM_GROUPS-1:0][LOW_W-1:0] mu_low_next;
  logic [NUM_GROUPS-1:0][HIGH_W-1:0] mu_high_next;
  logic [NUM_GROUPS-1:0] mu_carry_next;
  logic [NUM_GROUPS-1:0][LOW_W-1:0] hit_low_next;
  logic [NUM_GROUPS-1:0][HIGH_W-1:0] hit_high_next;
  logic [NUM_GROUPS-1:0] hit_carry_next;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      mu_high_next[g]  = mu_high[g] + HIGH_W'(mu_carry[g]);
      hit_high_next[g] = hit_high[g] + HIGH_W'(hit_carry[g]);
      if (add_valid[g]) begin
        {mu_carry_next[g], mu_low_next[g]} = (LOW_W + 1)'(mu_low[g]) + (LOW_W + 1)'(mu_add_q[g]);
        {hit_carry_next[g], hit_low_next[g]} = (LOW_W + 1)'(hit_low[g]) + (LOW_W + 1)'(hs_add_q[g]);
      end else begin
        mu_low_next[g]    = mu_low[g];
        hit_low_next[g]   = hit_low[g];
        mu_carry_next[g]  = 1'b0;
        hit_carry_next[g] = 1'b0;
      end
    end
  end

  logic [NUM_GROUPS-1:0] mu_low_parity;
  logic [NUM_GROUPS-1:0] mu_high_parity;
  logic [NUM_GROUPS-1:0] hit_low_parity;
  logic [NUM_GROUPS-1:0] hit_high_parity;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mu_low          <= '0;
      mu_high         <= '0;
      mu_carry        <= '0;
      hit_low         <= '0;
      hit_high        <= '0;
      hit_carry       <= '0;
      mu_low_parity   <= '0;
      mu_high_parity  <= '0;
      hit_low_parity  <= '0;
      hit_high_parity <= '0;
    end else begin
      mu_low    <= mu_low_next;
      mu_high   <= mu_high_next;
      mu_carry  <= mu_carry_next;
      hit_low   <= hit_low_next;
      hit_high  <= hit_high_next;
      hit_carry <= hit_carry_next;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        mu_low_parity[g]   <= ^{mu_carry_next[g], mu_low_next[g]};
        mu_high_parity[g]  <= ^mu_high_next[g];
        hit_low_parity[g]  <= ^{hit_carry_next[g], hit_low_next[g]};
        hit_high_parity[g] <= ^hit_high_next[g];
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      mu_integral[g]  = {mu_high[g], mu_low[g]};
      hit_integral[g] = {hit_high[g], hit_low[g]};
    end
  end

  // PARITY CHECK
  // Every part is checked in every cycle in which the integrals are in use, and a failure stays
  // marked until the next clear.
  logic [NUM_GROUPS-1:0] mu_error;
  logic [NUM_GROUPS-1:0] hit_error;
  logic [NUM_GROUPS-1:0] gain_failed;
  logic [NUM_GROUPS-1:0] mu_failed;
  logic [NUM_GROUPS-1:0] hit_failed;
  logic [NUM_GROUPS-1:0] lane_error;
  logic [NUM_GROUPS-1:0] lane_failed;

  assign lane_error = lane_bad | add_error;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      mu_error[g] = check[g] && ((^{mu_carry[g], mu_low[g], mu_low_parity[g]})
          || (^{mu_high[g], mu_high_parity[g]}));
      hit_error[g] = check[g] && ((^{hit_carry[g], hit_low[g], hit_low_parity[g]})
          || (^{hit_high[g], hit_high_parity[g]}));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      gain_failed <= '0;
      mu_failed   <= '0;
      hit_failed  <= '0;
      lane_failed <= '0;
    end else begin
      gain_failed <= gain_failed | gain_bad;
      mu_failed   <= mu_failed | mu_error;
      hit_failed  <= hit_failed | hit_error;
      lane_failed <= lane_failed | lane_error;
    end
  end

  assign mu_poison  = gain_failed | lane_failed | mu_failed | mu_error;
  assign hit_poison = gain_failed | lane_failed | hit_failed | hit_error;

  // PARITY EVENTS
  // One event per word and nibble, at its first failure. Failures in one cycle are reported
  // lowest first: gains, then mu integrals, then hit integrals, then lane values. Only a double
  // fault fails two.
  logic [NUM_GROUPS-1:0] gain_new;
  logic [NUM_GROUPS-1:0] mu_new;
  logic [NUM_GROUPS-1:0] hit_new;
  logic [NUM_GROUPS-1:0] lane_new;
  logic found;
  ulm_mu_parity_field_e found_field;
  logic [GROUP_W-1:0] found_group;
  logic [BUNCH_W-1:0] found_bunch;

  assign gain_new = gain_bad & ~gain_failed;
  assign mu_new   = mu_error & ~mu_failed;
  assign hit_new  = hit_error & ~hit_failed;
  assign lane_new = lane_error & ~lane_failed;

  // Each kind finds its lowest group on its own, and the kinds are then taken in order. The bunch
  // only goes with a gain failure, so it follows the gain search alone and stays off the integral
  // and lane checks.
  logic               gain_found;
  logic               mu_found;
  logic               hit_found;
  logic               lane_found;
  logic [GROUP_W-1:0] gain_group;
  logic [GROUP_W-1:0] mu_group;
  logic [GROUP_W-1:0] hit_group;
  logic [GROUP_W-1:0] lane_group;

  always_comb begin
    gain_group = '0;
    mu_group   = '0;
    hit_group  = '0;
    lane_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (gain_new[g]) gain_group = GROUP_W'(g);
      if (mu_new[g]) mu_group = GROUP_W'(g);
      if (hit_new[g]) hit_group = GROUP_W'(g);
      if (lane_new[g]) lane_group = GROUP_W'(g);
    end
    gain_found = gain_new != '0;
    mu_found   = mu_new != '0;
    hit_found  = hit_new != '0;
    lane_found = lane_new != '0;
  end

  always_comb begin
    found       = gain_found || mu_found || hit_found || lane_found;
    found_field = PARITY_GAIN;
    found_group = gain_group;
    if (!gain_found) begin
      if (mu_found) begin
        found_field = PARITY_MU_INTEGRAL;
        found_group = mu_group;
      end else if (hit_found) begin
        found_field = PARITY_HIT_INTEGRAL;
        found_group = hit_group;
      end else if (lane_found) begin
        found_field = PARITY_LANE;
        found_group = lane_group;
      end
    end

    found_bunch = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (gain_found && in_result[l].valid && in_result[l].side.gain_bad
          && in_result[l].side.group == gain_group) begin
        found_bunch = in_result[l].side.bunch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) event_valid <= 1'b0;
    else event_valid <= found;
  end

  always_ff @(posedge clk) begin
    event_field <= found_field;
    event_group <= found_group;
    event_bunch <= found_bunch;
  end

endmodule
