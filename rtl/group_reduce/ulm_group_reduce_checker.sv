// Bound assertions on the group reducer's input rate and group counts.
module ulm_group_reduce_checker
  import ulm_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_valid,
    input logic                                out_valid,
    input logic [NUM_GROUPS-1:0][HITCNT_W-1:0] out_hits,
    input logic [NUM_GROUPS-1:0]               out_zero
);

  // INPUT RATE
  a_one_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("port data valid on consecutive cycles");

  // GROUP COUNTS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
        ((out_hits[g] <= HITCNT_W'(PORT_CHANNELS)) && (out_zero[g] == (out_hits[g] == '0))))
    else $error("group %0d count out of range", g);
  end

endmodule
