// Count invariants of the histogram accumulator, bound from the testbench.
module ulm_hist_acc_checker
  import ulm_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               soft_reset,
    input logic       [          NSIZE_W-1:0] nibble_size,
    input logic                               in_valid,
    input logic                               in_run,
    input logic                               in_restart,
    input logic                               in_discard,
    input logic       [           NTAG_W-1:0] in_tag,
    input logic       [          BUNCH_W-1:0] in_bunch,
    input logic       [       NUM_GROUPS-1:0] in_zero,
    input logic                               rdo_start,
    input logic                               rdo_nib_bad,
    input logic       [           NTAG_W-1:0] rdo_tag,
    input logic                               rdo_valid,
    input logic       [          BUNCH_W-1:0] rdo_bunch,
    input logic       [$clog2(NUM_PORTS)-1:0] rdo_port,
    input ulm_hdata_t                         rdo_word,
    input ulm_ecc_e                           rdo_ecc,
    input logic                               rdo_done,
    input logic       [        NUM_BANKS-1:0] event_sources,
    input logic                               take,
    input logic                               pend_valid,
    input logic       [        NUM_BANKS-1:0] word_sources,
    input logic                               readout_open
);

  localparam int COUNT_W = ZC_W + 1;
  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int MAX_HITS = 16;

`ifndef FORMAL
  // SHADOW COUNTS
  // The counts are left out of the proofs, which check one watched word instead.
  // Per bunch and group, the checker counts the crossings with hits and the
  // crossings of the nibble, and remembers the tag of the restart that began the
  // count. A restart copies the running counts into the readout snapshot.
  logic [COUNT_W-1:0] hit_crossings [NUM_SLOTS] [NUM_GROUPS];
  logic [COUNT_W-1:0] crossings     [NUM_SLOTS];
  logic [ NTAG_W-1:0] start_tag     [NUM_SLOTS];
  logic               started       [NUM_SLOTS];
  logic [COUNT_W-1:0] snap_hits     [NUM_SLOTS] [NUM_GROUPS];
  logic [COUNT_W-1:0] snap_crossings[NUM_SLOTS];
  logic               snap_exact    [NUM_SLOTS];

  logic [SLOT_AW-1:0] in_slot;

  assign in_slot = in_bunch[SLOT_AW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_SLOTS; b++) started[b] <= 1'b0;
    end else if (in_valid && in_run) begin
      if (in_restart || in_discard) begin
        snap_exact[in_slot] <= started[in_slot] && !in_discard && (start_tag[in_slot] == prev_tag(
            in_tag
        ));
        snap_crossings[in_slot] <= crossings[in_slot];
        crossings[in_slot] <= COUNT_W'(1);
        start_tag[in_slot] <= in_tag;
        started[in_slot] <= 1'b1;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          snap_hits[in_slot][g]     <= hit_crossings[in_slot][g];
          hit_crossings[in_slot][g] <= COUNT_W'(!in_zero[g]);
        end
      end else begin
        crossings[in_slot] <= crossings[in_slot] + COUNT_W'(1);
        for (int g = 0; g < NUM_GROUPS; g++) begin
          hit_crossings[in_slot][g] <= hit_crossings[in_slot][g] + COUNT_W'(!in_zero[g]);
        end
      end
    end
  end

`endif

  // READOUT WINDOW
  logic              open;
  logic              open_nib_bad;
  logic [NTAG_W-1:0] open_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open         <= 1'b0;
      open_nib_bad <= 1'b0;
      open_tag     <= '0;
    end else if (soft_reset) begin
      open <= 1'b0;
    end else if (rdo_start) begin
      open         <= 1'b1;
      open_nib_bad <= rdo_nib_bad;
      open_tag     <= rdo_tag;
    end else if (rdo_done) begin
      open <= 1'b0;
    end
  end

`ifndef FORMAL
  // WORD CHECK
  // A word is checked when its count began with a restart of the nibble being
  // read out, the nibble is not flagged bad and the word decoded cleanly.
  logic [SLOT_AW-1:0] rdo_slot;
  logic [COUNT_W-1:0] expected_n;
  logic               check_word;
  logic               sum_ok;
  logic               hits_ok;
  logic               length_ok;

  assign rdo_slot = rdo_bunch[SLOT_AW-1:0];
  assign expected_n = COUNT_W'(1) << nibble_size;
  assign check_word = rdo_valid && open && !open_nib_bad && snap_exact[rdo_slot] &&
      ((rdo_ecc == ECC_OK) || (rdo_ecc == ECC_CORR));
  assign length_ok = (snap_crossings[rdo_slot] == expected_n);

  always_comb begin
    sum_ok  = 1'b1;
    hits_ok = 1'b1;
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      logic [COUNT_W-1:0] hit_count;
      hit_count = snap_hits[rdo_slot][GROUPS_PER_PORT*int'(rdo_port)+j];
      if ((COUNT_W'(rdo_word[j].zc) + hit_count) != expected_n) sum_ok = 1'b0;
      if (32'(rdo_word[j].hs) > MAX_HITS * 32'(hit_count)) hits_ok = 1'b0;
      if (32'(rdo_word[j].hs) < 32'(hit_count)) hits_ok = 1'b0;
    end
  end

  a_zero_plus_hit_is_n :
  assert property (@(posedge clk) disable iff (!rst_n) check_word |-> sum_ok && length_ok);

  a_hit_sum_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) check_word |-> hits_ok);
`endif

  // CONTROL INVARIANTS
  // One expression each, so the proofs take them as they are.
  logic one_event;
  logic one_word;

  assign one_event = (event_sources & (event_sources - NUM_BANKS'(1))) == '0;
  assign one_word  = (word_sources & (word_sources - NUM_BANKS'(1))) == '0;

  a_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!in_valid || (32'(in_bunch) < NUM_SLOTS)) && (!rdo_valid || (32'(rdo_bunch) < NUM_SLOTS)));

  a_word_inside_readout :
  assert property (@(posedge clk) disable iff (!rst_n) !rdo_valid || open);

  a_start_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !rdo_start || (!open && !rdo_valid));

  a_done_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) !rdo_done || (open && !rdo_valid));

  a_readout_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rdo_valid || (rdo_tag == open_tag));

  a_event_register_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) one_event);

  a_one_input_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && pend_valid));

  a_one_readout_word :
  assert property (@(posedge clk) disable iff (!rst_n) one_word);

  a_start_before_words :
  assert property (@(posedge clk) disable iff (!rst_n) !(rdo_valid && !readout_open));

endmodule
