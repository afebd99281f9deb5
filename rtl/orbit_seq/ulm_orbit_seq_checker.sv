// Assertions on the orbit sequencer, bound to ulm_orbit_seq.
module ulm_orbit_seq_checker
  import ulm_pkg::*;
#(
    parameter int NUM_EV_SLOTS = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          locked,
    input logic       [     PHASE_W-1:0] phase,
    input logic                          xing,
    input logic                          soft_reset,
    input logic       [     BUNCH_W-1:0] bunch,
    input logic                          restart,
    input logic                          discard,
    input logic       [     NSIZE_MAX:0] orbit_in_nibble,
    input logic       [     NSIZE_MAX:0] nibble_last,
    input logic                          run,
    input logic       [       LEN_W-1:0] orbit_len,
    input logic       [    NIBBLE_W-1:0] nibble,
    input logic       [     ORBIT_W-1:0] orbit,
    input logic                          open_push,
    input ulm_event_t                    open_ev,
    input logic                          strobe_push,
    input ulm_event_t                    strobe_ev,
    input logic                          jump_push,
    input ulm_event_t                    jump_ev,
    input logic       [NUM_EV_SLOTS-1:0] slot_push,
    input logic       [NUM_EV_SLOTS-1:0] slot_pop,
    input logic       [NUM_EV_SLOTS-1:0] slot_valid,
    input logic                          err_valid,
    input logic                          cross_end,
    input logic                          new_nibble,
    input logic                          boundary,
    input logic                          sreset_act,
    input logic                          held_open,
    input logic                          tag_wait,
    input logic                          nstart_pend,
    input logic                          sreset_pend,
    input logic                          step_pend,
    input logic                          step_outside,
    input logic                          act_now,
    input logic                          orbit_start,
    input logic                          mark_now,
    input logic                          scan_mode,
    input ulm_scan_word_t                scan_status,
    input logic                          scan_open_push,
    input ulm_event_t                    scan_open_ev
);

  localparam int GAP_W = 5;
  localparam int MAX_CROSSING = 2 * NUM_PHASES - 1;
  localparam int STABLE_W = 5;

  logic [GAP_W-1:0] since_xing;
  logic [STABLE_W-1:0] len_stable;

  always_ff @(posedge clk) begin
    if (!rst_n) since_xing <= '0;
    else if (xing) since_xing <= GAP_W'(1);
    else if (since_xing != '0 && since_xing != '1) since_xing <= since_xing + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) len_stable <= '0;
    else if (orbit_len != $past(orbit_len)) len_stable <= '0;
    else if (len_stable != '1) len_stable <= len_stable + 1'b1;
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

  // PHASE
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase < PHASE_W'(NUM_PHASES));

  a_xing_phase0 :
  assert property (@(posedge clk) disable iff (!rst_n) xing == (locked && phase == '0));

  a_xing_single :
  assert property (@(posedge clk) disable iff (!rst_n) xing |=> !xing);

  a_crossing_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      xing && since_xing != '0 |-> since_xing >= GAP_W'(NUM_PHASES - 1) &&
          since_xing <= GAP_W'(MAX_CROSSING));

  a_soft_reset_xing :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |-> xing);

  // CONTEXT
  a_bunch_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      xing && orbit_len != '0 && len_stable == '1 |-> LEN_W'(bunch) < orbit_len);

  a_restart_first_orbit :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> orbit_in_nibble == '0);

  a_restart_at_orbit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && xing && restart && !$past(restart) |-> bunch == '0);

  // An orbit start after a marked crossing never ends the nibble. Each one that falls where the
  // nibble would end lets it run one orbit more, and nothing else does.
  logic [NSIZE_MAX:0] extra_orbits;

  always_ff @(posedge clk) begin
    if (!rst_n || open_push) extra_orbits <= '0;
    else if ((jump_push || strobe_push) && orbit_start && orbit_in_nibble >= nibble_last)
      extra_orbits <= extra_orbits + 1'b1;
  end

  a_nibble_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      xing && run |-> 32'(orbit_in_nibble) <= 32'(nibble_last) + 32'(extra_orbits));

  a_discard_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> restart);

  // EVENT QUEUE
  a_slot_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_push & slot_valid & ~slot_pop) == '0);

  a_event_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid |-> since_reset >= 1 && $past(slot_pop != '0));

  // The slots take their fields from registers, so check them against the counters they precede
  a_open_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && open_push |=> open_ev.tag == nibble[NTAG_W-1:0] && open_ev.a == 32'(nibble) &&
          open_ev.b == 32'(orbit));

  a_strobe_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && strobe_push |=> strobe_ev.tag == nibble[NTAG_W-1:0]);

  a_jump_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && jump_push |=> jump_ev.tag == nibble[NTAG_W-1:0]);

  // HELD TAGS
  // Only a boundary or a soft reset opens a tag whose map is held.
  a_no_held_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cross_end && new_nibble && !boundary && !sreset_act |-> !held_open);

  // A boundary never waits, so a step pending there acts with every other command.
  a_wait_keeps_nstart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cross_end && tag_wait && nstart_pend && !boundary |=> nstart_pend);

  a_wait_keeps_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cross_end && tag_wait && step_pend && !boundary && scan_mode |=> step_pend);

  a_wait_not_sreset :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wait |-> !sreset_pend);

  // SCAN STEPS
  a_step_at_orbit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cross_end && act_now && step_pend |-> orbit_start && !mark_now);

  a_step_boundary_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cross_end && boundary && step_pend |->
      act_now ##1 (!run || (restart && discard && bunch == '0)));

  a_step_number_at_orbit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && scan_status.step != $past(scan_status.step) |->
      $past(cross_end && orbit_start && act_now));

  // A step is counted as acting outside a run exactly when the run is stopped after its orbit start.
  a_step_outside_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cross_end && act_now && step_pend |=> step_outside == !run);

  a_step_outside_acted :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_outside |-> since_reset >= 1 && $past(cross_end && act_now && step_pend) && xing);

  a_scan_zero_bits :
  assert property (@(posedge clk) disable iff (!rst_n) scan_status.zero == '0);

  a_uncertain_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && !$past(scan_mode) && !run |-> !scan_status.uncertain);

  // The error manager sets the scan word only after the opening has cleared the map.
  a_scan_open_with_open :
  assert property (@(posedge clk) disable iff (!rst_n) scan_open_push |-> open_push && scan_mode);

  a_scan_open_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && scan_open_push |=> scan_open_ev.tag == nibble[NTAG_W-1:0] &&
          scan_open_ev.a == 32'({1'b1, scan_status.uncertain, 14'd0, scan_status.step}) &&
          scan_open_ev.b == '0);

endmodule
