// Bound assertions on the port receiver's crossing schedule and error state.
module ulm_port_rx_checker
  import ulm_pkg::*;
#(
    parameter int NUM_STAGES  = 4,
    parameter int STAGE_STATE = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 xing,
    input logic [ NUM_STAGES:1]                 stage,
    input logic                                 tag_event_pending,
    input logic [NUM_PORTS-1:0]                 late_fail,
    input logic                                 out_valid,
    input logic [NUM_PORTS-1:0]                 out_port_err,
    input logic [NUM_PORTS-1:0][PORT_HIT_W-1:0] out_hits
);

  // CROSSING SCHEDULE
  a_xing_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) xing |-> (stage == '0))
  else $error("xing closer than %0d cycles", NUM_STAGES + 1);

  a_event_queue :
  assert property (@(posedge clk) disable iff (!rst_n) tag_event_pending |-> !stage[STAGE_STATE])
  else $error("queued tag event overtaken by a new crossing");

  // The reducer's failures come back between two crossings' events
  a_late_fail_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (late_fail != '0) |->
      !(stage[STAGE_STATE] || tag_event_pending))
  else $error("reducer failure collides with the crossing's own events");

  // PORT ERROR STATE
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_error_hits_zero :
    assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_port_err[p]) |->
        (out_hits[p] == '0))
    else $error("port %0d in error with hits", p);
  end

endmodule
