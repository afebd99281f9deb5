  // FAULTS AT NIBBLE EDGES

  localparam int EDGE_BUNCH = 40;
  localparam int FIRST_SLOT_BUNCH = 24;  // bunch words below it may already sit in the sender

  // Position of a crossing in its nibble, as the random test names it
  function automatic int strike_position(ulm_nibble nib, longint crossing);
    return position_of(crossing, nib.first_crossing, nib.orbit_len, nib.nibble_size);
  endfunction

  task automatic check_position(int position, int wanted, string what);
    /*verilator no_inline_task*/
    if (position != wanted) begin
      test_errors++;
      $error("%s fell at position %0d of its nibble, expected %0d", what, position, wanted);
    end
  endtask

  // HISTOGRAM WORD ERRORS
  // The word is charged to the nibble whose counts it holds, and its readout finds the error
  task automatic hist_strike(ulm_nibble owner, int unsigned bunch, int unsigned port, bit double);
    /*verilator no_inline_task*/
    int unsigned first_bit = $urandom_range(0, 127);
    int unsigned second_bit = (first_bit + $urandom_range(1, 127)) % 128;
    if (double) owner.uncorrectable(bunch, port);
    else begin
      owner.status[bunch*TB_PORTS+port] = ECC_CORR;
      owner.hist_sbe++;
    end
    hist_flip(bunch, port, first_bit);
    if (double) hist_flip(bunch, port, second_bit);
    fault_nibble = owner.number;
    $display("crossing %0d: histogram word of bunch %0d port %0d struck at bit %0d%s, read out with nibble %0d",
             env.crossing, bunch, port, first_bit, double ? $sformatf(" and %0d", second_bit) : "", owner.number);
  endtask

  // The first strike lands while the word still holds the counts of nibble 0 that this restart orbit
  // reads out. The second lands in the last crossing of nibble 1, long after the word's last update.
  task automatic hist_error_at_nibble_edges(bit double);
    /*verilator no_inline_task*/
    int kind = double ? FK_HIST_DBE : FK_HIST_SBE;
    int unsigned last_orbit;
    int position;
    short_orbit(80);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    last_orbit = (1 << cfg.nibble_size) - 1;
    wait_nibbles(1);

    wait_position(0, 0);
    position = strike_position(env.current, env.crossing);
    check_position(position, FP_FIRST_CROSSING, "histogram strike");
    hist_strike(env.last_finished, EDGE_BUNCH, 3, double);
    env.repredict(env.last_finished);
    count_fault(kind, position);

    wait_position(last_orbit, cfg.orbit_len - 1);
    position = strike_position(env.current, env.crossing);
    check_position(position, FP_LAST_CROSSING, "histogram strike");
    hist_strike(env.current, EDGE_BUNCH - 20, 6, double);
    count_fault(kind, position);

    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    check_event(double ? EV_HIST_DBE : EV_HIST_SBE, 2, "histogram word errors read out");
    check_event(double ? EV_HIST_SBE : EV_HIST_DBE, 0, "histogram word errors of the other kind");
    check_event(EV_HIST_POISON, 0, "histogram words poisoned");
  endtask

  // STROBE SLIPS
  task automatic wait_crossing(longint target);
    /*verilator no_inline_task*/
    while (env.crossing < target) @(posedge clk);
  endtask

  // The slip starts in `crossing`, where the block first finds the strobe outside phase 0. The
  // crossing before it is stretched for a late strobe and the crossing itself shortened for an early one.
  task automatic slip_strobe(longint crossing, int unsigned cycles_late);
    /*verilator no_inline_task*/
    if (cycles_late < 6) begin
      wait_crossing(crossing - 2);
      env.stretch_next = cycles_late;
    end else begin
      wait_crossing(crossing - 1);
      env.shorten_left = 12 - cycles_late;
    end
  endtask

  // The map keeps its strobe and BCR fields and the histogram, slot and coefficient words. A port word
  // sampled twice in the slip can fail its tag, and the counts of the nibble are unknown.
  function automatic void mark_strobe_slip(ulm_nibble nib, longint crossing);
    longint offset = crossing - nib.first_crossing;
    nib.nib_bad = 1;
    nib.counts_unknown = 1;
    nib.strobe_flag = 1;
    nib.jump_pos = {20'(offset / nib.orbit_len), 12'(offset % nib.orbit_len)};
    foreach (nib.map_care[i]) nib.map_care[i] = '0;
    nib.map_care[0] = 32'h0000_FFFF;
    nib.map_care[1] = '1;
    nib.map_care[2] = '1;
    nib.map_care[3] = '1;
    nib.map_care[6] = '1;
    nib.map_care[7] = '1;
  endfunction

  // The first slip is found in the last crossing of nibble 0, which therefore runs one orbit long. The
  // second is found in the first crossing of nibble 1, in its restart orbit.
  task automatic strobe_slip_at_nibble_edges(int unsigned cycles_late);
    /*verilator no_inline_task*/
    int kind = cycles_late < 6 ? FK_STROBE_LATE : FK_STROBE_EARLY;
    ulm_nibble nib;
    longint target;
    bit [31:0] value;
    short_orbit(80);
    cfg.bc_offset = 40;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();

    wait_position(1, 0);
    nib = env.current;
    target = nib.first_crossing + (longint'(cfg.orbit_len) << cfg.nibble_size) - 1;
    slip_strobe(target, cycles_late);
    mark_strobe_slip(nib, target);
    fault_nibble = nib.number;
    env.marked_orbit_start = 1;

    // The crossing count of the longer nibble goes unchecked, as after a jump
    nib.short_orbit = 1;
    count_fault(kind, strike_position(nib, target));
    check_position(strike_position(nib, target), FP_LAST_CROSSING, "strobe slip");

    target += 1 + cfg.orbit_len;
    slip_strobe(target, cycles_late);
    wait_crossing(target);
    nib = env.current;
    if (nib.first_crossing != target) begin
      test_errors++;
      $error("model: nibble %0d opened in crossing %0d, expected %0d after the longer nibble", nib.number,
             nib.first_crossing, target);
    end
    mark_strobe_slip(nib, target);
    fault_nibble = nib.number;
    count_fault(kind, strike_position(nib, target));
    check_position(strike_position(nib, target), FP_FIRST_CROSSING, "strobe slip");

    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    read_reg(REG_EM_COUNTER + EV_STROBE, value);
    $display("strobe events: %0d", value);
    if (value < 2) begin
      test_errors++;
      $error("%0d strobe events after two slips", value);
    end else env.coverage.sample_event(EV_STROBE);
  endtask

  // COMMAND BIT FLIPS
  // A read of ID sent as raw bits, with bit `flipped` inverted and its first bit in `start`
  task automatic send_flipped_read(longint start, int unsigned flipped, output ulm_frame frame);
    /*verilator no_inline_task*/
    frame = ulm_frame::read(cfg.chip_id, REG_ID);
    frame.kind = FRAME_RAW;
    frame.free_position = 1;
    frame.not_before = start;
    frame.bits[flipped] = !frame.bits[flipped];
    env.commands.push(frame);
    wait_sent(frame, "read frame with a flipped bit", 4 * cfg.orbit_len);
    if (frame.start_crossing != start) begin
      test_errors++;
      $error("the frame started in crossing %0d, expected %0d", frame.start_crossing, start);
    end
    command_flips++;
  endtask

  // The first frame ends in the last crossing of nibble 0 with its last pad set, so the flush and the
  // idle guard straddle the boundary. The second starts in the last crossing of nibble 1 with an opcode
  // bit flipped. The BCR ends in bunch 47, right before the first frame, and the second frame's guard
  // ends before the next BCR.
  task automatic command_bit_at_nibble_end();
    /*verilator no_inline_task*/
    ulm_frame frame;
    ulm_nibble nib;
    int unsigned last_orbit;
    longint nibble_end;
    int position;
    short_orbit(80);
    cfg.bc_offset = 48;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    last_orbit = (1 << cfg.nibble_size) - 1;

    wait_position(last_orbit, 0);
    nib = env.current;
    nibble_end = nib.first_crossing + (longint'(cfg.orbit_len) << cfg.nibble_size) - 1;
    send_flipped_read(nibble_end - 31, 31, frame);
    fault_nibble = nib.number;
    position = strike_position(nib, frame.last_crossing);
    check_position(position, FP_LAST_CROSSING, "flipped pad bit");
    count_fault(FK_COMMAND, position);

    wait_nibbles(1);
    wait_position(last_orbit, 0);
    nib = env.current;
    nibble_end = nib.first_crossing + (longint'(cfg.orbit_len) << cfg.nibble_size) - 1;
    send_flipped_read(nibble_end, 3, frame);
    fault_nibble = nib.number + 1;
    position = strike_position(nib, frame.start_crossing);
    check_position(position, FP_LAST_CROSSING, "frame with a flipped opcode bit");
    count_fault(FK_COMMAND, position);

    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    check_counter(RFC_CMD_OPCODE, 1, "frames flushed for an unknown opcode");
    check_counter(RFC_CMD_PARITY, 1, "frames flushed for a bad marker, pad or parity");
  endtask

  // SLOT WORD UPSETS WHILE THE SINK HOLDS A RECORD
  // Slot content of each nibble's bunch words, kept from the model when the nibble ends
  bit [31:0] slot_content[4][TB_NUM_SLOTS];
  int unsigned slot_sbe_struck;
  int unsigned slot_dbe_struck;

  function automatic void keep_slot_content(int unsigned number);
    for (int b = 0; b < int'(cfg.orbit_len); b++) begin
      slot_content[number%4][b] = {16'(env.model.mu_c_prime[b]), 16'(env.model.raw[b])};
    end
  endfunction

  // Wait for the next nibble end and keep what the model predicts for its slot
  task automatic next_nibble_kept();
    /*verilator no_inline_task*/
    wait_nibbles(1);
    keep_slot_content(env.last_finished.number);
  endtask

  // The sink takes the record on the stream, then holds the next one
  task automatic let_record_out();
    /*verilator no_inline_task*/
    int unsigned target = env.sink.records_done + 1;
    env.sink.hold = 0;
    while (env.sink.records_done < target) @(posedge clk);
    env.sink.hold = 1;
  endtask

  // Address of the only slot word that holds `value`, or -1
  function automatic void find_slot_word(bit [31:0] value, output int slot, output int address, output int hits);
    slot = -1;
    address = -1;
    hits = 0;
    for (int s = 0; s < 2; s++) begin
      for (int a = 0; a < SLOT_MACRO_WORDS; a++) begin
        logic [SLOT_WORD_W-1:0] stored = slot_peek(s, a);
        for (int shift = 0; shift <= SLOT_WORD_W - 32; shift++) begin
          if (stored[shift+:32] === value) begin
            slot = s;
            address = a;
            hits++;
          end
        end
      end
    end
  endfunction

  // One bunch word of the record held on the stream is struck in the current crossing
  task automatic strike_held_record(int unsigned number, bit double, int wanted);
    /*verilator no_inline_task*/
    ulm_expected_record rec;
    int unsigned length = cfg.orbit_len;
    int unsigned offset = $urandom_range(0, length - 1);
    int unsigned first_bit = $urandom_range(0, SLOT_WORD_W - 1);
    int unsigned second_bit = (first_bit + $urandom_range(1, SLOT_WORD_W - 1)) % SLOT_WORD_W;
    int bunch = -1;
    int slot;
    int address;
    int hits;
    int position;
    if (m_axis_tvalid !== 1'b1 || env.sink.words.size() != 0 || !env.scoreboard.expected.exists(number)) begin
      test_errors++;
      $error("record %0d is not held on the stream for the slot strike", number);
      return;
    end
    rec = env.scoreboard.expected[number];

    // A bunch whose slot word is unique in both slots
    for (int i = 0; i < int'(length) && bunch < 0; i++) begin
      int unsigned candidate = FIRST_SLOT_BUNCH + (offset + i) % (length - FIRST_SLOT_BUNCH);
      find_slot_word(slot_content[number%4][candidate], slot, address, hits);
      if (hits == 1) bunch = candidate;
    end
    if (bunch < 0) begin
      test_errors++;
      $error("no bunch word of record %0d is unique in the slots", number);
      return;
    end

    position = strike_position(env.current, env.crossing);
    check_position(position, wanted, "slot strike");
    slot_flip(slot, address, first_bit);
    if (double) slot_flip(slot, address, second_bit);
    $display("crossing %0d: slot %0d address %0d (bunch %0d of record %0d) struck at bit %0d%s", env.crossing, slot,
             address, bunch, number, first_bit, double ? $sformatf(" and %0d", second_bit) : "");

    // Trailers count the error, and a double-bit word goes out as stored
    if (double) begin
      rec.words[rec.length()-3] = 32'h0001_0000;
      rec.words[rec.length()-2] = {1'b1, 19'b0, 12'(bunch)};
      rec.care[REC_HEADER_WORDS+bunch] = '0;
      rec.care[rec.length()-1] = '0;
      slot_dbe_struck++;
    end else begin
      rec.words[rec.length()-3] = 32'h0000_0001;
      if (rec.all_cared()) rec.words[rec.length()-1] = ulm_crc32::of_words(rec.words, rec.length() - 1);
      else rec.care[rec.length()-1] = '0;
      slot_sbe_struck++;
    end
    fault_nibble = number;
    count_fault(FK_SLOT, position);
  endtask

  // Four records, each held across a nibble edge and struck once: in the first crossing, in the last
  // orbit, in the restart orbit and in the last crossing of a nibble
  task automatic slot_word_at_nibble_edges();
    /*verilator no_inline_task*/
    int unsigned last_orbit;
    short_orbit(80);
    env.sink.stall_permille = 0;
    env.sink.long_stall_permille = 0;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    env.sink.hold = 1;
    start_run();
    last_orbit = (1 << cfg.nibble_size) - 1;
    next_nibble_kept();

    // Record 0 waits through nibble 1, and record 1 is claimed beside it
    next_nibble_kept();
    wait_position(0, 0);
    strike_held_record(0, 0, FP_FIRST_CROSSING);
    let_record_out();

    wait_position(last_orbit, 10);
    strike_held_record(1, 1, FP_LAST_ORBIT);
    let_record_out();

    // Record 2 waits through nibble 3
    next_nibble_kept();
    next_nibble_kept();
    wait_position(0, EDGE_BUNCH);
    strike_held_record(2, 0, FP_RESTART_ORBIT);
    let_record_out();

    wait_position(last_orbit, cfg.orbit_len - 1);
    strike_held_record(3, 1, FP_LAST_CROSSING);
    env.sink.hold = 0;

    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(5);
    check_event(EVENT_SLOT_SBE, slot_sbe_struck, "slot words corrected while sending");
    check_event(EVENT_SLOT_DBE, slot_dbe_struck, "slot words uncorrectable while sending");
  endtask

  // COEFFICIENT COPY HELD WRONG
  // The scrubber repairs a single flip before the word is next loaded, so one bit of copy 1 is set
  // against copy 0 again at every negedge while the hold lasts. Every load in that time then reads a
  // disagreeing copy, and the vote still gives the right value.
  localparam int COEF_GAIN_WORD = 64;  // gains of groups 0 and 1, loaded after every restart orbit

  bit coef_hold;
  int unsigned coef_hold_bit;
  int unsigned coef_hold_writes;

`ifndef ULM_TB_NO_FAULTS
  if (TB_NUM_SLOTS <= 256) begin : g_coef_hold
    always @(negedge clk) begin
      if (coef_hold && `ULM_COEF_FF(`ULM_COEF_COPY1)[COEF_GAIN_WORD][coef_hold_bit] ==
                       `ULM_COEF_FF(`ULM_COEF_COPY0)[COEF_GAIN_WORD][coef_hold_bit]) begin
        `ULM_COEF_FF(`ULM_COEF_COPY1)[COEF_GAIN_WORD][coef_hold_bit] =
            ~`ULM_COEF_FF(`ULM_COEF_COPY0)[COEF_GAIN_WORD][coef_hold_bit];
        coef_hold_writes++;
      end
    end
  end
`endif

  // Held through the restart orbit of nibble 1 and the gain load after it
  task automatic coefficient_copy_held_through_load();
    /*verilator no_inline_task*/
    bit [31:0] value;
    if (!faults_compiled() || TB_NUM_SLOTS > 256) begin
      test_errors++;
      $error("the coefficient hold needs fault injection and the flip-flop copies of the 256-slot build");
      return;
    end
    short_orbit(80);
    env.map_care_default[7] = 32'hFF00_FFFF;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);

    coef_hold_bit = 7;
    coef_hold = 1;
    wait_position(8, 0);
    coef_hold = 0;
    $display("crossing %0d: coefficient word %0d of copy 1 set wrong %0d times", env.crossing, COEF_GAIN_WORD,
             coef_hold_writes);
    if (coef_hold_writes == 0) begin
      test_errors++;
      $error("the coefficient copy was never set wrong");
    end

    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    read_reg(REG_EM_COUNTER + EV_COEF_LOAD, value);
    $display("coefficient loads with a disagreeing copy: %0d", value);
    if (value == 0) begin
      test_errors++;
      $error("no load with a disagreeing coefficient copy was counted");
    end else env.coverage.sample_event(EV_COEF_LOAD);
    read_reg(REG_RF_COUNTER + RFC_COEF_VOTE, value);
    $display("coefficient reads with a disagreeing copy: %0d", value);
    if (value == 0) begin
      test_errors++;
      $error("no coefficient read with a disagreeing copy was counted");
    end
  endtask

  // COEFFICIENT PORT HANDSHAKE COPY
  // One copy of a client's busy flag is flipped while the client has no read in flight. A single flag
  // would then hold the client's requests back for good, so the gain loads after the next restart
  // orbit would never finish.
  localparam int COEF_HANDSHAKE_MU_BUSY = 9;
  localparam int COEF_HANDSHAKE_AG_BUSY = 8;

  task automatic coef_handshake_strike(int unsigned copy, int unsigned bit_index);
    /*verilator no_inline_task*/
`ifndef ULM_TB_NO_FAULTS
    int unsigned waited = 0;
    while (`ULM_COEF_HANDSHAKE[bit_index] !== 1'b0 && waited < 100_000) begin
      @(negedge clk);
      waited++;
    end
    flip_register(FLIP_COEF_HANDSHAKE, copy, bit_index);
`endif
  endtask

  task automatic coef_upset_handshake_copy();
    /*verilator no_inline_task*/
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    short_orbit(80);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    coef_handshake_strike(1, COEF_HANDSHAKE_MU_BUSY);
    wait_nibbles(1);
    coef_handshake_strike(2, COEF_HANDSHAKE_AG_BUSY);
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(4);
  endtask

  task automatic run_gap_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "hist_single_error_at_nibble_edges": hist_error_at_nibble_edges(0);
      "hist_double_error_at_nibble_edges": hist_error_at_nibble_edges(1);
      "command_bit_at_nibble_end": command_bit_at_nibble_end();
      "slot_word_at_nibble_edges": slot_word_at_nibble_edges();
      "strobe_late_at_nibble_edges": strobe_slip_at_nibble_edges(3);
      "strobe_early_at_nibble_edges": strobe_slip_at_nibble_edges(10);
      "coefficient_copy_held_through_load": coefficient_copy_held_through_load();
      "coef_upset_handshake_copy": coef_upset_handshake_copy();
      default: found = 0;
    endcase
  endtask
