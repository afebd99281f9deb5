  // HELD TAGS

  // Every nibble gets a parity error on its own port, so each record must carry its own map
  bit port_per_nibble;
  longint port_error_nibble = -1;

  always @(posedge clk) begin
    if (port_per_nibble && env_ready && env.current != null && longint'(env.current.number) != port_error_nibble) begin
      port_error_nibble = env.current.number;
      env.digitizer.parity_fault_at[env.current.number % TB_PORTS] = env.current.first_crossing + 70;
    end
  end

  // With K = 128 a correction takes eight orbits of 80, so a record starts well after its nibble's end
  // At L = 80 and K = 128 the correction of the nibble before, with its reload of four templates,
  // has ended by this orbit of the next nibble, so that record is READY.
  localparam int unsigned TAG_READY_ORBIT = 12;

  task automatic tag_settings();
    /*verilator no_inline_task*/
    if (!cfg.randomize() with {
      orbit_len == 80;
      nibble_size == 8;
      afterglow_k == 128;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    cfg.bc_offset = 0;
    env.sink.stall_permille = 0;
    $display("%s", cfg.describe());
  endtask

  task automatic send_fast(bit [7:0] code, string what);
    /*verilator no_inline_task*/
    ulm_frame frame = ulm_frame::fast(code);
    env.commands.push(frame);
    wait_sent(frame, what);
  endtask

  task automatic send_control(bit enable);
    /*verilator no_inline_task*/
    ulm_frame frame = ulm_frame::write(cfg.chip_id, REG_CONTROL, {31'b0, enable});
    env.commands.push(frame);
    wait_sent(frame, enable ? "run enable" : "run disable");
  endtask

  // The command just sent acts at the next orbit start
  task automatic expect_next_orbit_start(longint start, string what);
    /*verilator no_inline_task*/
    longint target = start + env.dut_orbit_len;
    if (env.current == null || env.current.first_crossing != target) begin
      test_errors++;
      $error("%s: nibble opened in crossing %0d, expected the orbit start in crossing %0d", what,
             env.current == null ? -1 : env.current.first_crossing, target);
    end
  endtask

  task automatic wait_opened(longint number, string what);
    /*verilator no_inline_task*/
    longint limit = env.crossing + 20 * env.dut_orbit_len;
    while (env.nibble_number <= number && env.crossing < limit) @(posedge clk);
    if (env.nibble_number <= number || !env.run) begin
      test_errors++;
      $error("%s: no nibble opened within 20 orbits", what);
    end
  endtask

  task automatic check_waited(int unsigned waits, string what);
    /*verilator no_inline_task*/
    if (env.tag_waits == waits) begin
      test_errors++;
      $error("%s never met a held tag", what);
    end else $display("%s waited %0d orbit starts for the tag", what, env.tag_waits - waits);
  endtask

  task automatic tag_run_end(int unsigned records);
    /*verilator no_inline_task*/
    wait_nibbles(1);
    port_per_nibble = 0;
    stop_run();
    drain();
    check_matched(records);
  endtask

  // Three nibble starts at the orbit starts after a nibble end. The third would reopen the tag of the
  // nibble whose record is still in correction.
  task automatic nibble_start_held_tag();
    /*verilator no_inline_task*/
    longint start;
    int unsigned waits;
    tag_settings();
    hardware_reset();
    configure();
    port_per_nibble = 1;
    start_run();
    wait_nibbles(1);

    for (int i = 0; i < 2; i++) begin
      start = env.current.first_crossing;
      send_fast(OPC_NIBBLE_START, "nibble start");
      wait_opened(env.nibble_number, "nibble start");
      expect_next_orbit_start(start, "nibble start");
    end
    waits = env.tag_waits;
    send_fast(OPC_NIBBLE_START, "nibble start on a held tag");
    wait_opened(env.nibble_number, "nibble start on a held tag");
    check_waited(waits, "nibble start");
    tag_run_end(2);
  endtask

  // Run stop and start at six orbit starts in a row after a nibble end
  task automatic run_restart_held_tag();
    /*verilator no_inline_task*/
    longint start;
    int unsigned waits;
    tag_settings();
    hardware_reset();
    configure();
    port_per_nibble = 1;
    start_run();
    wait_nibbles(1);

    for (int i = 0; i < 2; i++) begin
      start = env.crossing - env.bunch;
      send_control(0);
      while (env.run) @(posedge clk);
      if (env.crossing != start + env.dut_orbit_len) begin
        test_errors++;
        $error("run disable acted in crossing %0d, expected %0d", env.crossing, start + env.dut_orbit_len);
      end
      start = env.crossing;
      send_control(1);
      wait_opened(env.nibble_number, "run enable");
      expect_next_orbit_start(start, "run enable");
    end
    start = env.crossing - env.bunch;
    send_control(0);
    while (env.run) @(posedge clk);
    waits = env.tag_waits;
    send_control(1);
    wait_opened(env.nibble_number, "run enable on a held tag");
    check_waited(waits, "run enable");
    tag_run_end(2);
  endtask

  // A record held on the stream and one in correction, then soft resets at three orbit starts in a
  // row. The first frees the slot and the map of the nibble in correction, so the third reopens its
  // tag at once.
  task automatic soft_reset_held_tag();
    /*verilator no_inline_task*/
    longint start;
    int unsigned acted;
    tag_settings();
    hardware_reset();
    configure();
    port_per_nibble = 1;
    env.sink.hold = 1;
    start_run();
    wait_nibbles(2);
    if (m_axis_tvalid !== 1'b1 || env.scoreboard.busy_slots() != 2) begin
      test_errors++;
      $error("expected a record held on the stream and both slots busy, valid %b, %0d slots busy", m_axis_tvalid,
             env.scoreboard.busy_slots());
    end

    for (int i = 0; i < 3; i++) begin
      start = env.crossing - env.bunch;
      acted = env.soft_resets_acted;
      send_fast(OPC_SOFT_RESET, "soft reset");
      while (env.soft_resets_acted == acted && env.crossing < start + 2 * env.dut_orbit_len) @(posedge clk);
      if (env.soft_resets_acted == acted || env.crossing != start + env.dut_orbit_len) begin
        test_errors++;
        $error("soft reset %0d acted in crossing %0d, expected %0d", i, env.crossing, start + env.dut_orbit_len);
      end
    end
    if (env.tag_waits != 0 || env.records_freed != 1) begin
      test_errors++;
      $error("model: %0d waits for a tag, %0d slots freed, expected none and one", env.tag_waits,
             env.records_freed);
    end
    env.sink.hold = 0;
    tag_run_end(2);
  endtask

  // Records 0 and 1 go out back to back, which gives the gap from a CRC word to the next record. The
  // sink holds the next record on the stream again.
  task automatic measure_start_gap();
    /*verilator no_inline_task*/
    longint limit;
    env.sink.hold = 1;
    start_run();
    wait_nibbles(2);
    wait_position(TAG_READY_ORBIT, 0);
    env.sink.hold = 0;
    limit = env.crossing + 4 * env.dut_orbit_len;
    while ((env.start_gap <= 0 || env.scoreboard.matched < 2) && env.crossing < limit) @(posedge clk);
    if (env.start_gap <= 0) begin
      test_errors++;
      $error("record 1 did not follow record 0 on the stream");
    end
    env.sink.hold = 1;
  endtask

  // Release the record held on the stream so that the waiting record starts in `start_phase` of the
  // crossing that begins in `orbit_start_cycle`
  task automatic release_for_start(longint orbit_start_cycle, int unsigned start_phase);
    /*verilator no_inline_task*/
    int remaining = ulm_model::record_length(env.dut_orbit_len, env.dut_sec_aux, env.dut_sec_bkg) - env.sink.words.size();
    longint release_cycle = orbit_start_cycle + start_phase - env.start_gap - remaining;
    while (env.cycle < release_cycle) @(negedge clk);
    env.sink.hold = 0;
  endtask

  // A record that waits behind the one on the stream starts in phase 7 or 8 of the crossing where a
  // soft reset acts, the last phase at which it is kept and the first at which its slot is freed
  task automatic soft_reset_cut_off(int unsigned start_phase);
    /*verilator no_inline_task*/
    longint orbit_start_cycle;
    longint limit;
    int unsigned acted;
    tag_settings();
    hardware_reset();
    configure();
    port_per_nibble = 1;
    measure_start_gap();
    if (env.start_gap <= 0) return;

    // Record 2 held on the stream, record 3 READY
    wait_nibbles(2);
    wait_position(TAG_READY_ORBIT, 0);
    acted = env.soft_resets_acted;
    send_fast(OPC_SOFT_RESET, "soft reset");
    @(negedge clk);
    orbit_start_cycle = env.cycle - env.phase + longint'(TB_CYCLES_PER_XING) * (env.dut_orbit_len - env.bunch);
    release_for_start(orbit_start_cycle, start_phase);
    limit = env.crossing + 2 * env.dut_orbit_len;
    while ((env.soft_resets_acted == acted || env.soft_reset_open) && env.crossing < limit) @(posedge clk);
    $display("record 3 aimed at phase %0d of the soft reset crossing: kept %0d, freed %0d", start_phase,
             env.records_kept, env.records_freed);
    if (env.reset_cycle != orbit_start_cycle || env.records_kept + env.records_freed != 1 ||
        (start_phase <= ulm_env::SEND_LAST_PHASE) != (env.records_kept == 1)) begin
      test_errors++;
      $error("model: soft reset in cycle %0d, expected %0d, records kept %0d and freed %0d", env.reset_cycle,
             orbit_start_cycle, env.records_kept, env.records_freed);
    end
    tag_run_end(start_phase <= ulm_env::SEND_LAST_PHASE ? 5 : 4);
  endtask

  // The record of the held map starts in phase 8 or 9 of an orbit-start crossing, the last phase at
  // which its release lets the waiting nibble start act there and the first at which it does not. The
  // record is held behind another one on the stream, whose CRC word sets its start.
  task automatic nibble_start_release_cut_off(int unsigned start_phase);
    /*verilator no_inline_task*/
    longint orbit_start;
    longint orbit_start_cycle;
    int unsigned waits;
    tag_settings();
    hardware_reset();
    configure();
    port_per_nibble = 1;
    measure_start_gap();
    if (env.start_gap <= 0) return;

    // Record 2 held on the stream, record 3 waits with its map held
    wait_nibbles(2);
    for (int i = 0; i < 2; i++) begin
      longint start = env.current.first_crossing;
      send_fast(OPC_NIBBLE_START, "nibble start");
      wait_opened(env.nibble_number, "nibble start");
      expect_next_orbit_start(start, "nibble start");
    end
    waits = env.tag_waits;
    send_fast(OPC_NIBBLE_START, "nibble start on a held tag");
    wait_position(TAG_READY_ORBIT, 0);
    @(negedge clk);
    orbit_start = env.crossing + 2 * env.dut_orbit_len;
    orbit_start_cycle = env.cycle - env.phase + longint'(TB_CYCLES_PER_XING) * 2 * env.dut_orbit_len;
    release_for_start(orbit_start_cycle, start_phase);
    wait_opened(env.nibble_number, "nibble start on a held tag");
    check_waited(waits, "nibble start");
    $display("record 3 started in phase %0d of crossing %0d, the nibble start acted in crossing %0d",
             env.stream_start_cycle - orbit_start_cycle, orbit_start, env.current.first_crossing);
    if (env.current.first_crossing != orbit_start + (start_phase > ulm_env::RELEASE_LAST_PHASE ? env.dut_orbit_len : 0)) begin
      test_errors++;
      $error("model: the nibble start acted in crossing %0d after a record start in phase %0d of crossing %0d",
             env.current.first_crossing, start_phase, orbit_start);
    end
    tag_run_end(5);
  endtask

  // COEFFICIENT CLEAR
  localparam int ST_COEF_INIT = 5;

  // Every coefficient word reads 0 after a hardware reset, and a record made with them matches
  task automatic coef_clear_after_reset();
    /*verilator no_inline_task*/
    bit [31:0] value;
    tag_settings();
    hardware_reset();
    crossings(IDLE_GUARD + 2);
    read_reg(REG_STATUS, value);
    if (value[ST_COEF_INIT]) begin
      test_errors++;
      $error("STATUS %08h: coefficient clear still running", value);
    end
    for (int i = 0; i < 64; i++) check_reg(REG_COEF_H + 10'(i), 0, "h after reset");
    for (int i = 0; i < 16; i++) check_reg(REG_COEF_GAIN + 10'(i), 0, "gain after reset");
    for (int i = 0; i < TB_NUM_SLOTS / 32; i++) check_reg(REG_COEF_FILL + 10'(i), 0, "filling mask after reset");

    env.push_config(0);
    while (!env.commands.idle()) @(posedge clk);
    env.commands.bcr_enable = 1;
    crossings(3 * cfg.orbit_len + 70);
    start_run();
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(1);
  endtask

  // MERGED MAPS
  // The sink holds the record of nibble 0 on the stream at n = 4, so nibble 1 waits in its slot, nibbles
  // 2 to 4 are dropped and the boundary that opens nibble 5 reopens tag 1. Nibble 5 gets a port error
  // and a flushed frame before the sink lets go and a second port error after it, so the record of
  // nibble 1 carries part of its events and the record of nibble 5 all of both nibbles.
  task automatic held_tag_reopened_merged_map();
    /*verilator no_inline_task*/
    ulm_frame frame;
    int unsigned flushes;
    int unsigned merged_seen = 0;
    scan_settings(80, 4, 0);
    env.sink.stall_permille = 0;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    port_per_nibble = 1;
    env.keep_records = 1;
    env.sink.hold = 1;
    start_run();

    while (env.nibble_number < 5 && env.run) @(posedge clk);
    wait_position(1, cfg.bc_offset % cfg.orbit_len);
    if (env.nibble_number != 5 || env.reopenings != 1) begin
      test_errors++;
      $error("nibble %0d running with %0d reopenings, expected nibble 5 to reopen tag 1", env.nibble_number,
             env.reopenings);
    end

    // one flipped bit in a read frame: EV_STEP_UNCERTAIN with tag 1
    flushes = env.scan_flushes;
    frame = ulm_frame::read(cfg.chip_id, REG_ID);
    frame.kind = FRAME_RAW;
    frame.free_position = 1;
    frame.bits[9] = !frame.bits[9];
    env.commands.push(frame);
    wait_sent(frame, "read frame with a flipped bit");
    crossings(IDLE_GUARD + 2);
    if (env.scan_flushes != flushes + 1) begin
      test_errors++;
      $error("the flipped read frame was not flushed in scan mode");
    end

    wait_position(4, 0);
    env.sink.hold = 0;
    wait_position(8, 0);
    if (env.merged_records != 1) begin
      test_errors++;
      $error("record of nibble 1 not settled with the events of nibble 5 (%0d merged records)", env.merged_records);
    end
    env.digitizer.parity_fault_at[2] = env.crossing + 100;

    wait_nibbles(2);
    port_per_nibble = 0;
    stop_run();
    drain();
    check_matched(4);
    if (env.merge_words_open != 0) begin
      test_errors++;
      $error("%0d map words of the merged record were left out of the compare", env.merge_words_open);
    end
    check_event(EV_STEP_UNCERTAIN, env.uncertain_events, "frames flushed in scan mode during the run");

    // Beside the model's compare: port flags and the step-uncertain bit of both nibbles where they belong
    foreach (env.kept[i]) begin
      word_q_t words = env.kept[i];
      bit [7:0] ports = words[REC_MAP_FIRST][31:24];
      if (words[1] == 1 || words[1] == 5) merged_seen++;
      if (words[1] == 1 && (ports != 8'h22 || !words[REC_SCAN_WORD][SCAN_UNCERTAIN_BIT])) begin
        test_errors++;
        $error("record 1: port flags %02h and scan word %08h, expected ports 1 and 5 and the step-uncertain bit",
               ports, words[REC_SCAN_WORD]);
      end
      if (words[1] == 5 && (ports != 8'h26 || !words[REC_SCAN_WORD][SCAN_UNCERTAIN_BIT])) begin
        test_errors++;
        $error("record 5: port flags %02h and scan word %08h, expected ports 1, 2 and 5 and the step-uncertain bit",
               ports, words[REC_SCAN_WORD]);
      end
    end
    if (merged_seen != 2) begin
      test_errors++;
      $error("%0d of the records of nibbles 1 and 5 were received", merged_seen);
    end
  endtask

  task automatic run_tag_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "nibble_start_held_tag": nibble_start_held_tag();
      "run_restart_held_tag": run_restart_held_tag();
      "soft_reset_held_tag": soft_reset_held_tag();
      "nibble_start_release_cut_off_8": nibble_start_release_cut_off(8);
      "nibble_start_release_cut_off_9": nibble_start_release_cut_off(9);
      "soft_reset_cut_off_7": soft_reset_cut_off(7);
      "soft_reset_cut_off_8": soft_reset_cut_off(8);
      "coef_clear_after_reset_top": coef_clear_after_reset();
      "held_tag_reopened_merged_map": held_tag_reopened_merged_map();
      default: found = 0;
    endcase
  endtask
