// Concurrent assertions on the error manager, bound from the testbench.
module ulm_err_mgr_checker
  import ulm_pkg::*;
#(
    parameter int MARCH_DEPTH = 2 * NUM_SLOTS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   map_req,
    input logic                   map_ack,
    input logic                   bist_active,
    input logic                   bist_ce,
    input logic                   bist_we,
    input logic [BIST_ADDR_W-1:0] bist_addr,
    input logic                   selftest_start,
    input logic                   selftest_busy,
    input logic                   selftest_done,
    input logic                   run_enable,
    input logic                   reinit,
    input logic                   pending,
    input logic                   fault
);

  localparam int ACK_LATENCY = 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  logic [$clog2(ACK_LATENCY+1)-1:0] since_reset;

  ulm_reset_age #(.LIMIT(ACK_LATENCY)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // MAP HAND-OVER
  a_map_acked :
  assert property (rst_n && map_req |-> ##ACK_LATENCY map_ack);

  a_map_ack_after_req :
  assert property (map_ack |-> since_reset >= ACK_LATENCY && $past(map_req, ACK_LATENCY));

  // SELF-TEST
  a_busy_done_exclusive :
  assert property (!(selftest_busy && selftest_done));

  a_active_only_busy :
  assert property (bist_active |-> selftest_busy);

  a_write_enabled :
  assert property (bist_we |-> bist_ce && bist_active);

  a_addr_in_depth :
  assert property (bist_ce |-> 32'(bist_addr) < MARCH_DEPTH);

  a_start_when_free :
  assert property (selftest_start |-> !selftest_busy);

  a_not_during_run :
  assert property (selftest_busy |-> !run_enable);

  a_done_on_finish :
  assert property (since_reset >= 1 && $fell(selftest_busy) |-> selftest_done);

  // RECOVERY
  a_reinit_pulse :
  assert property (reinit |=> !reinit);

  a_reinit_pending :
  assert property (reinit |-> since_reset >= 1 && $past(pending));

  a_fault_pends :
  assert property (rst_n && since_reset >= 1 && $rose(fault) && !reinit && !$past(reinit) |=>
      pending);

endmodule
