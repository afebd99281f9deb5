// Assertions on the command receiver, bound to ulm_cmd_rx.
module ulm_cmd_rx_checker
  import ulm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              xing,
    input logic [       3:0] fast,
    input logic              step_last,  // last bit of a step frame sampled
    input logic              scan_step,
    input logic              step_seen,
    input logic [SCAN_STEP_W-1:0] step,
    input logic              flush,
    input logic              wr,
    input logic              rd,
    input logic              rvalid,
    input logic [       4:0] errors,
    input logic              rdbk_out,
    input logic              rdbk_oe,
    input logic              line_busy,
    input logic [       7:0] surv
);

  localparam int GAP_W = 6;
  localparam int MIN_CROSSING = NUM_PHASES - 1;
  localparam int RVALID_LIMIT = 8;

  logic [GAP_W-1:0] since_fast;
  logic             any_fast;

  assign any_fast = fast != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) since_fast <= '1;
    else if (any_fast) since_fast <= '0;
    else if (since_fast != '1) since_fast <= since_fast + 1'b1;
  end

  // CYCLES SINCE RESET
  logic [1:0] since_reset;

  ulm_reset_age #(.LIMIT(3)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // CROSSING STROBE
  a_xing_single :
  assert property (@(posedge clk) disable iff (!rst_n) xing |=> !xing);

  // FAST COMMANDS
  a_fast_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fast));

  a_fast_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_fast |-> since_reset >= 2 && $past(xing, 2));

  a_fast_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_fast |-> since_fast >= GAP_W'(MIN_CROSSING - 1));

  // SCAN STEP
  a_step_at_last_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_step |-> since_reset >= 1 && $past(step_last));

  a_step_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_step |=> !scan_step);

  a_step_seen_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) step_seen == scan_step);

  a_step_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && !scan_step |-> $stable(step));

  a_step_not_with_fast :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_step && any_fast));

  // FLUSH
  a_flush_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |-> since_reset >= 2 && $past(xing, 2));

  a_flush_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);

  // REGISTER BUS
  a_wr_rd_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr && rd));

  a_bus_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr || rd || errors != '0) |-> since_reset >= 2 && $past(xing, 2));

  a_rvalid_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd |-> ##[1:RVALID_LIMIT] rvalid);

  // READ-BACK LINE
  a_oe_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) rdbk_oe |-> line_busy);

  a_out_needs_oe :
  assert property (@(posedge clk) disable iff (!rst_n) rdbk_out |-> rdbk_oe);

  a_line_after_xing :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && ($changed(rdbk_oe) || $changed(rdbk_out)) |-> $past(xing));

  // SURVEILLANCE
  a_surv_bound :
  assert property (@(posedge clk) disable iff (!rst_n) surv < 8'(SURVEILLANCE));

endmodule
