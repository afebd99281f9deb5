// Schedule, hand-over and event invariants of the background counters, bound from the testbench.
module ulm_bkg_count_checker
  import ulm_pkg::*;
#(
    parameter int ADD_PHASE = 2,
    parameter int HANDOVER_PHASE = 5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          xing,
    input logic [           PHASE_W-1:0] phase,
    input logic                          sec_bkg,
    input logic                          handover_active,
    input logic                          rdo_valid,
    input logic [$clog2(NUM_GROUPS)-1:0] rdo_group,
    input logic [             BKG_W-1:0] rdo_sum,
    input logic                          rdo_parity,
    input logic                          err_valid,
    input logic                          bkg_idle
);

  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int SEND_PHASE = HANDOVER_PHASE + 1;
  localparam int ADD_EVENT_PHASE = ADD_PHASE + 1;
  localparam int CLAIM_PHASE = 5;  // earliest phase after the slot claim of the readout

  logic sec_bkg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) sec_bkg_q <= 1'b0;
    else sec_bkg_q <= sec_bkg;
  end

  // PER-CROSSING TALLY
  // Each flag covers the cycles from the crossing strobe up to the cycle before.
  logic sum_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) sum_seen <= 1'b0;
    else if (xing) sum_seen <= rdo_valid;
    else sum_seen <= sum_seen || rdo_valid;
  end

  // HAND-OVER
  a_one_sum :
  assert property (@(posedge clk) disable iff (!rst_n) !(rdo_valid && !xing && sum_seen));

  a_sum_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rdo_valid || (phase == PHASE_W'(SEND_PHASE)));

  a_sum_after_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rdo_valid || (phase > PHASE_W'(CLAIM_PHASE)));

  a_sum_parity :
  assert property (@(posedge clk) disable iff (!rst_n) !rdo_valid || (rdo_parity == ^rdo_sum));

  // Groups leave in order from group 0. A hand-over that ends early is followed by one from 0.
  logic               sent_before;
  logic [GROUP_W-1:0] last_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_before <= 1'b0;
      last_group  <= '0;
    end else if (rdo_valid) begin
      sent_before <= 1'b1;
      last_group  <= rdo_group;
    end
  end

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rdo_valid || (rdo_group == '0) || (sent_before && (rdo_group == last_group + GROUP_W'(1))));

  // A hand-over takes 32 crossings, the first of them after the crossing that starts it.
  localparam int HANDOVER_W = $clog2(NUM_GROUPS + 2) + 1;

  logic [HANDOVER_W-1:0] handover_crossings;

  always_ff @(posedge clk) begin
    if (!rst_n || !handover_active) handover_crossings <= '0;
    else if (xing) handover_crossings <= handover_crossings + HANDOVER_W'(1);
  end

  a_handover_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover_crossings <= HANDOVER_W'(NUM_GROUPS + 1));

  // EVENTS
  a_event_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !err_valid || (phase == PHASE_W'(ADD_EVENT_PHASE)) || (phase == PHASE_W'(SEND_PHASE)));

  // SECTION OFF
  a_no_sum_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) sec_bkg || sec_bkg_q || !rdo_valid);

  a_no_event_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) sec_bkg || sec_bkg_q || !err_valid);

  a_idle_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) sec_bkg || sec_bkg_q || bkg_idle);

endmodule
