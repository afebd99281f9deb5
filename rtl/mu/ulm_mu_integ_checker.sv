// Bound assertion on the lanes that update the mu and hit integrals.
module ulm_mu_integ_checker
  import ulm_mu_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic           [LANES-1:0] lane_counts,        // lane result enters the integrals
    input ulm_mu_result_t             lane_result[LANES]
);

  for (genvar l = 1; l < LANES; l++) begin : g_distinct
    a_distinct_groups :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_counts[l] && lane_counts[l-1] |->
        lane_result[l].side.group != lane_result[l-1].side.group)
    else $error("two lanes update one integral");
  end

endmodule
