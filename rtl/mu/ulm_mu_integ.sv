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

  // LANE SUMS
  logic [LANES-1:0] counts;
  logic [INT_W-1:0] mu_next [LANES];
  logic [INT_W-1:0] hit_next[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      counts[l]   = in_result[l].valid && !in_result[l].side.excluded;
      mu_next[l]  = mu_integral[in_result[l].side.group] + INT_W'(in_result[l].mu);
      hit_next[l] = hit_integral[in_result[l].side.group] + INT_W'(in_result[l].side.hs);
    end
  end

  // WRITE BACK
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mu_integral  <= '0;
      hit_integral <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (counts[l]) begin
          mu_integral[in_result[l].side.group]  <= mu_next[l];
          hit_integral[in_result[l].side.group] <= hit_next[l];
        end
      end
    end
  end

endmodule
