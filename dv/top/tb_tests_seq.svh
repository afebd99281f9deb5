  // SEQUENCER CASES

  task automatic check_map_word(int unsigned number, int unsigned word, bit [31:0] expected, string what);
    /*verilator no_inline_task*/
    foreach (env.kept[i]) begin
      if (env.kept[i].size() <= REC_HEADER_WORDS || env.kept[i][1] != number) continue;
      if (env.kept[i][REC_MAP_FIRST+word] != expected) begin
        test_errors++;
        $error("%s: record %0d map word %0d is %08h, expected %08h", what, number, REC_MAP_FIRST + word,
               env.kept[i][REC_MAP_FIRST+word], expected);
      end else $display("%s: record %0d map word %0d = %08h", what, number, REC_MAP_FIRST + word, expected);
      return;
    end
    test_errors++;
    $error("%s: no record of nibble %0d was received", what, number);
  endtask

  // LATE STROBE SHIFT WITHOUT ITS FIRST MOVED STROBE
  // Crossing `start` + 2 is the last aligned one and lasts 12 + p cycles. The next strobe is left out,
  // so the strobes of the two crossings after it fall in phase p with every strobe matched by a
  // crossing: the shift is late whatever p. The block samples crossings `start` + 3 to + 5 ahead of
  // the driver and takes the inputs of the crossing before in each.
  task automatic late_shift_first_strobe_missing(int unsigned cycles_late);
    /*verilator no_inline_task*/
    longint start = env.crossing;
    ulm_nibble nib = env.current;
    longint offset = start + 3 - nib.first_crossing;
    $display("crossing %0d: strobe %0d cycles late from crossing %0d, its first strobe left out", start,
             cycles_late, start + 3);
    wait_crossing(start + 1);
    env.stretch_next = cycles_late;
    wait_crossing(start + 2);
    env.strobe_left_out = 1;
    env.lag_first = start + 3;
    env.lag_last = start + 5;
    if (!nib.nib_bad && !nib.strobe_flag) nib.jump_pos = {20'(offset / nib.orbit_len), 12'(offset % nib.orbit_len)};
    nib.nib_bad = 1;
    nib.strobe_flag = 1;
    wait_crossing(start + 8);
  endtask

  task automatic strobe_late_first_strobe_missing(int unsigned lateness[$]);
    /*verilator no_inline_task*/
    int unsigned length = $urandom_range(80, 99);
    int unsigned delay = $urandom_range(0, 6);
    int unsigned shifted[$];
    bit [31:0] value;
    short_orbit(length);
    cfg.bc_offset = length / 2;

    // Equal delays put the tag errors of every port in the same three crossings
    for (int p = 0; p < TB_PORTS; p++) cfg.port_delay[p] = 6'(delay);
    lateness.shuffle();
    env.keep_records = 1;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();

    // One shift per nibble, after the BCR of orbit 8
    foreach (lateness[i]) begin
      wait_nibbles(1);
      wait_position(MID_ORBIT, length / 2 + 4);
      shifted.push_back(env.current.number);
      late_shift_first_strobe_missing(lateness[i]);
    end
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(lateness.size() + 1);
    foreach (shifted[i]) check_map_word(shifted[i], 0, 32'hFFFF_0C00, $sformatf("shift of %0d cycles", lateness[i]));
    $display("model: %0d run crossings with a tag error", env.port_tag_events);
    if (env.port_tag_events != 3 * lateness.size()) begin
      test_errors++;
      $error("model: %0d crossings with a tag error, expected 3 per shift", env.port_tag_events);
    end
    check_event(EV_PORT_TAG, 3 * lateness.size(), "tag events, three per shift");
    check_event(EV_STROBE, lateness.size(), "strobe events, one per shift");
    check_event(EV_BCR_EARLY, 0, "early BCR events");
    check_event(EV_BCR_LATE, 0, "late BCR events");
    check_event(EV_BCR_MISSING, 0, "missing BCR events");
    check_event(EV_BCR_JUMP, 0, "jump events");
    read_reg(REG_STATUS, value);
    if (!value[ST_LOCKED]) begin
      test_errors++;
      $error("STATUS %08h: not locked after the shifts", value);
    end
  endtask

  // BCR MISSING BEFORE A RUN START
  // With bc_offset = 0 the BCR ends in bunch L-1. The BCR before the run's first orbit start S is left
  // out, and `missing` - 1 before it as well. Its window closes inside the run, but its expected position
  // lies outside it, so it raises nothing and only arms the adoption. The next BCR ends two crossings
  // late in bunch 1 of the run's second orbit and is adopted as a jump, charged with the late flag to
  // nibble 0, and its next crossing is an orbit start after a marked crossing.
  task automatic bcr_missing_run(int unsigned missing);
    /*verilator no_inline_task*/
    ulm_frame enable = ulm_frame::write(cfg.chip_id, REG_CONTROL, 32'h1);
    ulm_nibble nib;
    longint late_crossing;
    wait_commands();
    for (int i = 0; i < int'(missing); i++) begin
      while (env.bunch != cfg.orbit_len - 1) @(posedge clk);
      if (i + 1 == int'(missing)) env.commands.push(enable);
      env.commands.bcr_skip_next = 1;
      crossings(1);
    end
    while (!env.run) @(posedge clk);
    if (enable.last_crossing + longint'(cfg.orbit_len) < env.crossing) begin
      test_errors++;
      $error("run enable ended in crossing %0d, run started in %0d", enable.last_crossing, env.crossing);
    end
    nib = env.current;
    env.adopt_next_bcr = 1;
    env.commands.bcr_shift = 2;
    nib.bcr_flags[2] = 1;
    nib.bcr_count++;
    late_crossing = nib.first_crossing + cfg.orbit_len + 1;
    wait_crossing(late_crossing + 1);
    if (!nib.short_orbit || nib.jump_pos != {20'd1, 12'd1}) begin
      test_errors++;
      $error("model: the late BCR in crossing %0d was not adopted (jump %08h)", late_crossing, nib.jump_pos);
    end
    wait_nibbles(2);
    stop_run();
    drain(10 * nibble_cycles());
    check_map_word(nib.number, 0, 32'h0000_5401, $sformatf("%0d BCR missing before the run", missing));
    check_map_word(nib.number + 1, 0, 32'h0000_0000, "nibble after the jump");
  endtask

  task automatic bcr_missing_before_run_start();
    /*verilator no_inline_task*/
    short_orbit(80);
    cfg.bc_offset = 0;
    // A word in a delay line across the jump carries the old count, so the ports run without delay
    for (int p = 0; p < TB_PORTS; p++) cfg.port_delay[p] = 0;
    env.keep_records = 1;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    bcr_missing_run(1);
    bcr_missing_run(2);
    check_matched(4);
    check_event(EV_BCR_LATE, 2, "late BCR events");
    check_event(EV_BCR_JUMP, 2, "jump events");
    check_event(EV_BCR_MISSING, 0, "missing BCR events");
    check_event(EV_BCR_EARLY, 0, "early BCR events");
    check_event(EV_PORT_TAG, 0, "tag events");
  endtask

  // TWO EARLY BCRS IN A RESTART ORBIT
  // The BCR of nibble 0's last orbit is missing, so the next one would be adopted. Two BCRs come early
  // against the expected position X of nibble 1's restart orbit, where no jump is taken, and none at X.
  // Both are classified early against X and charged to nibble 1. The on-time BCR of the orbit after
  // ends the pending adoption without a move.
  task automatic bcr_two_early_in_restart_orbit();
    /*verilator no_inline_task*/
    int unsigned length = $urandom_range(100, 119);
    int unsigned expected;
    int unsigned first_early = $urandom_range(30, 39);
    int unsigned second_early = $urandom_range(1, 15);
    int unsigned last_orbit;
    ulm_frame extra = ulm_frame::fast(OPC_BCR);
    ulm_nibble missing_nibble;
    ulm_nibble early_nibble;
    short_orbit(length);
    cfg.bc_offset = $urandom_range((7 * length + 7) / 8, length - 1);
    expected = cfg.bc_offset - 1;
    env.keep_records = 1;
    $display("%s, BCRs %0d and %0d crossings early", cfg.describe(), first_early, second_early);
    hardware_reset();
    configure();
    start_run();
    last_orbit = (1 << cfg.nibble_size) - 1;

    wait_position(last_orbit, 2);
    missing_nibble = env.current;
    env.commands.bcr_skip_next = 1;
    missing_nibble.bcr_flags[1] = 1;
    missing_nibble.bcr_count++;

    // The skipped BCR has passed; the next two go early in the restart orbit
    wait_position(last_orbit, expected + 1);
    env.commands.bcr_shift = -int'(second_early);
    extra.not_before = env.crossing + (length - env.bunch) + (expected - first_early - 7);
    env.commands.push(extra);
    wait_nibbles(1);
    early_nibble = env.current;
    early_nibble.bcr_flags[3] = 1;
    early_nibble.bcr_count += 2;
    wait_sent(extra, "first early BCR");
    if (extra.last_crossing != early_nibble.first_crossing + expected - first_early) begin
      test_errors++;
      $error("first early BCR ended in crossing %0d, expected %0d", extra.last_crossing,
             early_nibble.first_crossing + expected - first_early);
    end

    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(2);
    check_map_word(missing_nibble.number, 0, 32'h0000_2001, "missing BCR");
    check_map_word(early_nibble.number, 0, 32'h0000_8002, "two early BCRs");
    check_event(EV_BCR_EARLY, 2, "early BCR events");
    check_event(EV_BCR_MISSING, 1, "missing BCR events");
    check_event(EV_BCR_LATE, 0, "late BCR events");
    check_event(EV_BCR_JUMP, 0, "jump events");
  endtask

  task automatic run_seq_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "strobe_late_first_strobe_missing": strobe_late_first_strobe_missing('{7, 8, 9, 10, 11});
      "bcr_missing_before_run_start": bcr_missing_before_run_start();
      "bcr_two_early_in_restart_orbit": bcr_two_early_in_restart_orbit();
      default: known = 0;
    endcase
  endtask
