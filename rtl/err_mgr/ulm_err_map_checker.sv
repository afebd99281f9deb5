// Concurrent assertions on the first-position search of an error map, bound from the testbench.
module ulm_err_map_checker
  import ulm_pkg::*;
#(
    parameter int NUM_SOURCES = 6
) (
    input logic                             clk,
    input logic                             rst_n,
    input ulm_event_t     [NUM_SOURCES-1:0] ev,
    input logic           [NUM_SOURCES-1:0] open_candidate,
    input logic           [NUM_SOURCES-1:0] open_pick,
    input logic           [NUM_SOURCES-1:0] jump_candidate,
    input logic           [NUM_SOURCES-1:0] jump_pick,
    input logic           [NUM_SOURCES-1:0] hist_candidate,
    input logic           [NUM_SOURCES-1:0] hist_pick,
    input logic           [NUM_SOURCES-1:0] excl_candidate,
    input logic           [NUM_SOURCES-1:0] excl_pick,
    input logic           [NUM_SOURCES-1:0] slot_candidate,
    input logic           [NUM_SOURCES-1:0] slot_pick,
    input logic           [NUM_SOURCES-1:0] aux_candidate,
    input logic           [NUM_SOURCES-1:0] aux_pick,
    input logic           [NUM_SOURCES-1:0] scan_candidate,
    input logic           [NUM_SOURCES-1:0] scan_pick,
    input logic                             reopen_waiting,
    input logic                             release_now,
    input logic                             flush,
    input ulm_scan_word_t                   map_scan
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one pick exactly when there is a candidate, and it is one of them
  function automatic bit picked_one(input logic [NUM_SOURCES-1:0] candidate,
                                    input logic [NUM_SOURCES-1:0] pick);
    return ((candidate == '0) ? (pick == '0) : $onehot(pick)) && ((pick & ~candidate) == '0);
  endfunction

  // no candidate lies before the pick, by {bunch, port} or by bunch alone
  function automatic bit none_before(input ulm_event_t [NUM_SOURCES-1:0] events,
                                     input logic [NUM_SOURCES-1:0] candidate,
                                     input logic [NUM_SOURCES-1:0] pick, input bit bunch_only);
    logic [14:0] pick_key;
    logic [14:0] key;
    bit          result;
    pick_key = '0;
    result   = 1'b1;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      key = bunch_only ? {events[s].a[BUNCH_W-1:0], 3'd0} : {events[s].a[BUNCH_W-1:0], events[s].a[14:12]};
      if (pick[s]) pick_key = key;
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      key = bunch_only ? {events[s].a[BUNCH_W-1:0], 3'd0} : {events[s].a[BUNCH_W-1:0], events[s].a[14:12]};
      if (candidate[s] && (key < pick_key)) result = 1'b0;
    end
    return result;
  endfunction

  // PICKS
  a_open_pick :
  assert property (picked_one(open_candidate, open_pick));

  a_jump_pick :
  assert property (picked_one(jump_candidate, jump_pick));

  a_hist_pick :
  assert property (picked_one(hist_candidate, hist_pick));

  a_excl_pick :
  assert property (picked_one(excl_candidate, excl_pick));

  a_slot_pick :
  assert property (picked_one(slot_candidate, slot_pick));

  a_aux_pick :
  assert property (picked_one(aux_candidate, aux_pick));

  a_scan_pick :
  assert property (picked_one(scan_candidate, scan_pick));

  // ORDER
  a_open_last :
  assert property ((open_candidate & ~((open_pick << 1) - 1'b1)) == '0);

  a_scan_last :
  assert property ((scan_candidate & ~((scan_pick << 1) - 1'b1)) == '0);

  a_jump_first :
  assert property ((jump_candidate & (jump_pick - 1'b1)) == '0);

  a_hist_first :
  assert property (none_before(ev, hist_candidate, hist_pick, 1'b0));

  a_excl_first :
  assert property (none_before(ev, excl_candidate, excl_pick, 1'b0));

  a_slot_first :
  assert property (none_before(ev, slot_candidate, slot_pick, 1'b1));

  a_aux_first :
  assert property (none_before(ev, aux_candidate, aux_pick, 1'b1));

  // HELD SCAN WORD
  // While a reopening waits, only bit 30 of the held map's scan word may change, and only to 1.
  localparam logic [31:0] UNCERTAIN_MASK = 32'h4000_0000;

  logic        holding;
  logic [31:0] held_fields;

  assign holding = reopen_waiting && !release_now && !flush;
  assign held_fields = map_scan & ~UNCERTAIN_MASK;

  // The disable condition reads rst_n as it is now, so an attempt that starts at the edge ending a
  // reset is not disabled. The sampled rst_n in the antecedent skips it.
  a_held_scan_word :
  assert property (rst_n && holding |=> $stable(held_fields));

  a_held_uncertain_kept :
  assert property (rst_n && holding && map_scan.uncertain |=> map_scan.uncertain);

endmodule
