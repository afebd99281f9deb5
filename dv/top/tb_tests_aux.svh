  // AUXILIARY RAM FAULTS
  localparam int AUX_ROWS = TB_NUM_SLOTS / 256;
  localparam int AUX_ROW_WORDS = 256;
  localparam int AUX_CHECK0_FIRST = 80;  // check bits of codeword 0 in ulm_aux_word_t
  localparam int AUX_CHECK2_FIRST = 248;

  bit aux_flip_pending;
  int unsigned aux_flip_ram;  // 0 the histogram, 1 and 2 the auxiliary RAM of slot 0 and 1
  int unsigned aux_flip_address;
  int unsigned aux_flip_bit;
  bit [2:0] aux_stuck;  // bit 7 of word 5 held at 1 in the RAMs set here, numbered as aux_flip_ram

`ifndef ULM_TB_NO_FAULTS
  for (genvar row = 0; row < AUX_ROWS; row++) begin : g_aux_flip
    always @(negedge clk) begin
      if (aux_flip_pending && aux_flip_ram == 0 && aux_flip_address / AUX_ROW_WORDS == row) begin
        `ULM_AUX_CORE(`ULM_AUX_RAM, row).flip(aux_flip_address % AUX_ROW_WORDS, aux_flip_bit);
      end
      if (aux_stuck[0] && row == 0) `ULM_AUX_CORE(`ULM_AUX_RAM, 0).mem[5][7] = 1'b1;
    end
  end
  for (genvar row = 0; row < AUX_ROWS; row++) begin : g_slot_aux_flip
    always @(negedge clk) begin
      if (aux_flip_pending && aux_flip_ram != 0 && aux_flip_address / AUX_ROW_WORDS == row) begin
        if (aux_flip_ram == 1) `ULM_AUX_CORE(`ULM_SLOT_AUX0, row).flip(aux_flip_address % AUX_ROW_WORDS, aux_flip_bit);
        else `ULM_AUX_CORE(`ULM_SLOT_AUX1, row).flip(aux_flip_address % AUX_ROW_WORDS, aux_flip_bit);
      end
      if (aux_stuck[1] && row == 0) `ULM_AUX_CORE(`ULM_SLOT_AUX0, 0).mem[5][7] = 1'b1;
      if (aux_stuck[2] && row == 0) `ULM_AUX_CORE(`ULM_SLOT_AUX1, 0).mem[5][7] = 1'b1;
    end
  end
`endif

  task automatic aux_flip(int unsigned ram, int unsigned bunch, int unsigned bit_index);
    /*verilator no_inline_task*/
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    aux_flip_ram = ram;
    aux_flip_address = bunch;
    aux_flip_bit = bit_index;
    aux_flip_pending = 1;
    @(negedge clk);
    @(posedge clk);
    aux_flip_pending = 0;
    flips_done++;
  endtask

  // SETTINGS
  // Every section on, edges drifting from the port's phase, out-of-time windows after the in-time
  // ones, and pairs on one group, on two groups of one port and on two ports
  task automatic aux_settings(int unsigned length = 80);
    /*verilator no_inline_task*/
    short_orbit(length);
    cfg.sec_aux = 1;
    cfg.drift_edges = 1;
    cfg.le_scan_ports = 8'hFF;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.phase_offset[p] = p % 4;
      cfg.oot_first[p] = 3'd5;
      cfg.oot_last[p] = 3'd7;
    end
    set_pair(0, 5, 5);
    set_pair(1, 4, 6);
    set_pair(2, 5, 18);
    set_pair(3, 30, 1);
    $display("%s", cfg.describe());
  endtask

  function automatic void set_pair(int unsigned pair, int unsigned a, int unsigned b);
    cfg.coinc_a[pair] = 5'(a);
    cfg.coinc_b[pair] = 5'(b);
  endfunction

  // RECORD FIELDS
  function automatic int unsigned aux_word_index(word_q_t words, int unsigned bunch, int unsigned word);
    int unsigned length = words[3][12:0];
    return REC_HEADER_WORDS + length + (length + 31) / 32 + 2 * TB_GROUPS + REC_AUX_WORDS * bunch + word;
  endfunction

  function automatic int unsigned record_bin(word_q_t words, int unsigned bunch, int unsigned bin);
    bit [159:0] bin_bits;
    for (int i = 0; i < 5; i++) bin_bits[32*i+:32] = words[aux_word_index(words, bunch, i)];
    return bin_bits[20*bin+:20];
  endfunction

  function automatic int unsigned record_coinc(word_q_t words, int unsigned bunch, int unsigned pair);
    bit [31:0] word = words[aux_word_index(words, bunch, 5 + pair / 2)];
    return pair % 2 ? word[28:16] : word[12:0];
  endfunction

  function automatic bit record_has_aux(word_q_t words);
    return words.size() > REC_HEADER_WORDS && words[0][0] &&
           words.size() == ulm_model::record_length(words[3][12:0], 1, words[0][SECTION_BKG]);
  endfunction

  task automatic check_records_kept(int unsigned count, bit with_aux);
    /*verilator no_inline_task*/
    foreach (env.kept[i]) begin
      if (env.kept[i].size() <= REC_HEADER_WORDS) continue;
      if (env.kept[i][0][0] != with_aux || with_aux && !record_has_aux(env.kept[i])) begin
        test_errors++;
        $error("record %0d has %0d words and aux bit %b, expected the section %s", env.kept[i][1],
               env.kept[i].size(), env.kept[i][0][0], with_aux ? "on" : "off");
      end
    end
    if (env.kept.size() < count) begin
      test_errors++;
      $error("%0d records received, expected at least %0d", env.kept.size(), count);
    end
  endtask

  // PHASE SCAN
  // Port 3 alone in the bins; its phase moves one bin per nibble, and so must the peak of its bins
  task automatic aux_phase_scan();
    /*verilator no_inline_task*/
    int unsigned port = 3;
    int unsigned phase_of[int unsigned];
    aux_settings();
    cfg.le_scan_ports = 8'(1 << port);
    cfg.phase_offset[port] = 0;
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    for (int n = 0; n < 5; n++) begin
      phase_of[env.nibble_number] = cfg.phase_offset[port];
      wait_nibbles(1);
      cfg.phase_offset[port] = n + 1;
    end
    stop_run();
    drain();
    check_matched(5);
    check_records_kept(5, 1);
    foreach (env.kept[i]) begin
      int unsigned number = env.kept[i][1];
      int unsigned sums[TB_BINS];
      int unsigned peak = 0;
      if (!record_has_aux(env.kept[i]) || !phase_of.exists(number)) continue;
      foreach (sums[k]) sums[k] = 0;
      for (int b = 0; b < int'(env.kept[i][3][12:0]); b++) begin
        for (int k = 0; k < TB_BINS; k++) sums[k] += record_bin(env.kept[i], b, k);
      end
      for (int k = 1; k < TB_BINS; k++) if (sums[k] > sums[peak]) peak = k;
      $display("nibble %0d: phase %0d, peak bin %0d, bins %0d %0d %0d %0d %0d %0d %0d %0d", number,
               phase_of[number], peak, sums[0], sums[1], sums[2], sums[3], sums[4], sums[5], sums[6], sums[7]);
      if (peak != phase_of[number]) begin
        test_errors++;
        $error("nibble %0d: the bins of port %0d peak at bin %0d, expected %0d", number, port, peak,
               phase_of[number]);
      end
    end
  endtask

  // COINCIDENCES
  // One particle through groups 5 and 18 in 30% of crossings over a low pile-up, or independent hits only
  task automatic aux_coincidence(bit correlated);
    /*verilator no_inline_task*/
    longint pair_total = 0;
    int unsigned crossings_seen = 0;
    aux_settings();
    cfg.mu_milli = correlated ? 200 : 1000;
    if (correlated) begin
      env.digitizer.pair_a = 5;
      env.digitizer.pair_b = 18;
      env.digitizer.pair_permille = 300;
      // The random channel mask can leave a pair group without a used channel, so no particle counts.
      cfg.chan_mask[1] = cfg.chan_mask[1] | cfg.group_mask[5];
      cfg.chan_mask[4] = cfg.chan_mask[4] | cfg.group_mask[18];
    end
    env.keep_records = 1;
    hardware_reset();
    run_records(2);
    check_records_kept(2, 1);
    foreach (env.kept[i]) begin
      if (!record_has_aux(env.kept[i])) continue;
      for (int b = 0; b < int'(env.kept[i][3][12:0]); b++) pair_total += record_coinc(env.kept[i], b, 2);
      crossings_seen += env.kept[i][3][12:0] << env.kept[i][3][19:16];
    end
    $display("pair 2 (groups 5 and 18): %0d coincidences in %0d crossings", pair_total, crossings_seen);
    if (correlated && pair_total * 4 < crossings_seen) begin
      test_errors++;
      $error("pair 2 counted %0d coincidences in %0d crossings, expected at least a quarter", pair_total,
             crossings_seen);
    end
    if (pair_total == 0) begin
      test_errors++;
      $error("pair 2 counted no coincidence");
    end
  endtask

  // CORNER CASES WITH EVERY SECTION ON
  task automatic aux_bcr_early_in_restart_orbit();
    /*verilator no_inline_task*/
    aux_settings();
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(0, 4);
    env.commands.bcr_shift = -1;
    env.current.bcr_flags[3] = 1;
    env.current.bcr_count++;
    env.coverage.sample_fault(1, 0);
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(2);
  endtask

  // LR-5: two check bits of bunch 10 flipped after its last update of nibble 1, so its restart read
  // is uncorrectable with the data as stored, and bunch 30 struck mid-nibble, so that a normal crossing
  // poisons it without an event
  task automatic aux_double_error_restart_and_normal();
    /*verilator no_inline_task*/
    int unsigned restart_bunch = 10;
    int unsigned normal_bunch = 30;
    aux_settings();
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, normal_bunch + 20);
    aux_flip(0, normal_bunch, 3);
    aux_flip(0, normal_bunch, 41);
    env.current.aux_poison(normal_bunch);
    crossings(cfg.orbit_len + 5);
    check_event(EV_AUX_DBE, 0, "no event while the word is poisoned");
    wait_position((1 << cfg.nibble_size) - 1, restart_bunch + 20);
    aux_flip(0, restart_bunch, AUX_CHECK0_FIRST);
    aux_flip(0, restart_bunch, AUX_CHECK0_FIRST + 1);
    env.current.aux_status[restart_bunch] = ECC_UNCORR;
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    check_event(EV_AUX_DBE, 2, "poisoned and uncorrectable auxiliary words");
    check_event(EV_AUX_SBE, 0, "no corrected auxiliary word");
    check_event(EV_HIST_DBE, 0, "the histogram is untouched");
  endtask

  // One data bit of bunch 50 in a normal crossing, one check bit of bunch 60 before its restart read
  task automatic aux_single_errors();
    /*verilator no_inline_task*/
    aux_settings();
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, 70);
    aux_flip(0, 50, 100);
    env.current.aux_sbe++;
    wait_position((1 << cfg.nibble_size) - 1, 75);
    aux_flip(0, 60, AUX_CHECK2_FIRST + 4);
    env.current.aux_status[60] = ECC_CORR;
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    check_event(EV_AUX_SBE, 2, "corrected auxiliary words");
    check_event(EV_AUX_DBE, 0, "no uncorrectable auxiliary word");
  endtask

  task automatic aux_filled_last_slot();
    /*verilator no_inline_task*/
    aux_settings(TB_NUM_SLOTS);
    cfg.abort_gap = 40;
    cfg.build_fill();
    cfg.fill[cfg.orbit_len-1] = 1;
    env.sink.stall_permille = 0;
    hardware_reset();
    run_records(1);
  endtask

  task automatic aux_port_error_last_crossing();
    /*verilator no_inline_task*/
    int unsigned port = 2;
    aux_settings();
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position((1 << cfg.nibble_size) - 1, 0);
    env.digitizer.parity_fault_at[port] = env.crossing + cfg.orbit_len - 1;
    env.coverage.sample_fault(0, 1);
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
  endtask

  task automatic aux_backpressure_two_nibbles();
    /*verilator no_inline_task*/
    aux_settings();
    hardware_reset();
    configure();
    env.sink.hold = 1;
    start_run();
    wait_nibbles(3);
    crossings(5 * cfg.orbit_len);
    env.sink.hold = 0;
    env.sink.stall_permille = 500;
    wait_nibbles(2);
    stop_run();
    drain();
    if (env.nibbles_dropped != 1) begin
      test_errors++;
      $error("%0d nibbles dropped, expected exactly 1", env.nibbles_dropped);
    end
    check_matched(3);
  endtask

  // LR-1: the mu unit of nibble 1 is struck while its auxiliary words are written into its slot. The
  // reinit frees that slot, and nibble 2 claims a slot and goes out with its section.
  task automatic aux_lr1_processing_fault();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    aux_settings();
    env.keep_records = 1;
    fault_run_start();
    struck = env.last_finished;
    wait_readout_bunch(STRUCK_READOUT_BUNCH);
    flip_register(FLIP_MU_STATE, 0, 0);
    pause_processing_checkers();
    report_drop(struck, 1);
    fault_run_end(2);
    check_unit_fault(0, "illegal state of the mu unit with the auxiliary section on");
    check_records_kept(2, 1);
  endtask

  // SECTION SWITCHED BETWEEN RUNS
  task automatic aux_run_once(bit section, int unsigned records);
    /*verilator no_inline_task*/
    int unsigned matched_before = env.scoreboard.matched;
    cfg.sec_aux = section;
    write_reg(REG_RECORD_SECTIONS, {31'b0, section});
    check_reg(REG_RECORD_SECTIONS, {31'b0, section}, "record sections");
    env.kept.delete();
    start_run();
    wait_nibbles(records);
    stop_run();
    drain();
    check_records_kept(records, section);
    if (env.scoreboard.matched < matched_before + records) begin
      test_errors++;
      $error("%0d records matched with the section %s, expected %0d", env.scoreboard.matched - matched_before,
             section ? "on" : "off", records);
    end
  endtask

  // A word spoiled while the section is off is never read: the discard restart of the next run
  // with the section on writes it first
  task automatic aux_section_on_off();
    /*verilator no_inline_task*/
    aux_settings();
    cfg.sec_aux = 0;
    env.keep_records = 1;
    hardware_reset();
    configure();
    aux_run_once(0, 1);
    aux_flip(0, 20, 3);
    aux_flip(0, 20, 90);
    aux_run_once(1, 2);
    aux_run_once(0, 1);
    aux_run_once(1, 1);
    check_event(EV_AUX_DBE, 0, "no auxiliary word read while the section was off");
    check_event(EV_AUX_SBE, 0, "no corrected auxiliary word");
  endtask

  // SLOT AUXILIARY RAM
  // Nibble 0 waits in slot 0 while one bit of bunch 12 and two check bits of bunch 13 flip there. The
  // sender corrects the first and sends the second as stored, with no event and no trailer count.
  task automatic aux_slot_ram_errors();
    /*verilator no_inline_task*/
    ulm_expected_record rec;
    aux_settings();
    env.sink.hold = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(2, 0);
    if (!env.scoreboard.expected.exists(0)) begin
      test_errors++;
      $error("no record of nibble 0 is waiting");
      return;
    end
    aux_flip(1, 12, 30);
    aux_flip(1, 13, AUX_CHECK2_FIRST);
    aux_flip(1, 13, AUX_CHECK2_FIRST + 5);
    rec = env.scoreboard.expected[0];
    rec.words[aux_record_index(rec.words, 12, 7)][31:30] = ECC_CORR;
    rec.words[aux_record_index(rec.words, 13, 7)][31:30] = ECC_UNCORR;
    rec.words[rec.words.size()-1] = ulm_crc32::of_words(rec.words, rec.words.size() - 1);
    env.sink.hold = 0;
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(2);
    check_event(EV_AUX_SBE, 0, "slot RAM errors raise no EV_AUX_SBE");
    check_event(EV_AUX_DBE, 0, "slot RAM errors raise no EV_AUX_DBE");
    check_event(int'(ulm_pkg::EV_SLOT_SBE), 0, "slot RAM errors of the section are not slot word errors");
  endtask

  function automatic int unsigned aux_record_index(bit [31:0] words[$], int unsigned bunch, int unsigned word);
    int unsigned length = words[3][12:0];
    return REC_HEADER_WORDS + length + (length + 31) / 32 + 2 * TB_GROUPS + REC_AUX_WORDS * bunch + word;
  endfunction

  // A write while the run is on is refused and counted, and the records keep the section of the claim
  task automatic aux_sections_refused();
    /*verilator no_inline_task*/
    aux_settings();
    cfg.sec_aux = 0;
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    write_reg(REG_RECORD_SECTIONS, 32'h1);
    check_reg(REG_RECORD_SECTIONS, 32'h0, "record sections after the refused write");
    wait_nibbles(2);
    stop_run();
    write_reg(REG_LE_SCAN_PORTS, 32'h0F);
    drain();
    check_matched(2);
    check_records_kept(2, 0);
    check_counter(RFC_WRITE_REFUSED, env.writes_refused, "refused writes");
    if (env.writes_refused < 1) begin
      test_errors++;
      $error("the model saw no refused write");
    end
  endtask

  // Reset values, read-back with the unused bits dropped, the new counters and self-test bits
  task automatic aux_registers();
    /*verilator no_inline_task*/
    bit [31:0] value;
    short_orbit(80);
    hardware_reset();
    crossings(IDLE_GUARD + 2);
    check_reg(REG_RECORD_SECTIONS, 32'h0, "RECORD_SECTIONS at reset");
    check_reg(REG_LE_SCAN_PORTS, 32'hFF, "LE_SCAN_PORTS at reset");
    check_reg(REG_COINC_PAIR, 32'h0, "COINC_PAIR0 at reset");
    check_reg(REG_COINC_PAIR + 1, 32'h0, "COINC_PAIR1 at reset");
    check_reg(REG_OOT_WINDOW, 32'h0707_0707, "OOT_WINDOW0 at reset");
    check_reg(REG_OOT_WINDOW + 1, 32'h0707_0707, "OOT_WINDOW1 at reset");
    write_reg(REG_RECORD_SECTIONS, 32'hFFFF_FFFF);
    write_reg(REG_LE_SCAN_PORTS, 32'hFFFF_FF5A);
    write_reg(REG_COINC_PAIR, 32'hFFFF_FFFF);
    write_reg(REG_COINC_PAIR + 1, 32'h1234_5678);
    write_reg(REG_OOT_WINDOW, 32'hFFFF_FFFF);
    write_reg(REG_OOT_WINDOW + 1, 32'h8142_2418);
    check_reg(REG_RECORD_SECTIONS, 32'h3, "RECORD_SECTIONS read-back");
    check_reg(REG_LE_SCAN_PORTS, 32'h5A, "LE_SCAN_PORTS read-back");
    check_reg(REG_COINC_PAIR, 32'h1F1F_1F1F, "COINC_PAIR0 read-back");
    check_reg(REG_COINC_PAIR + 1, 32'h1214_1618, "COINC_PAIR1 read-back");
    check_reg(REG_OOT_WINDOW, 32'h3F3F_3F3F, "OOT_WINDOW0 read-back");
    check_reg(REG_OOT_WINDOW + 1, 32'h0102_2418, "OOT_WINDOW1 read-back");
    check_counter(RFC_BAD_ADDR, 0, "no bad address");
    check_event(EV_AUX_SBE, 0, "EV_AUX_SBE at reset");
    check_event(EV_AUX_DBE, 0, "EV_AUX_DBE at reset");
    check_reg(REG_EM_COUNTER + EM_CODES_USED, 32'h0, "first unused event counter");

    // Self-test of every RAM, the auxiliary ones included
    do read_reg(REG_STATUS, value); while (value[5] && env.crossing < 100000);
    write_reg(REG_SELFTEST, 32'h1);
    do read_reg(REG_STATUS, value); while (value[ST_SELFTEST_BUSY] && env.crossing < 300000);
    env.selftest_finished();
    if (!value[ST_SELFTEST_DONE]) begin
      test_errors++;
      $error("self-test did not finish, STATUS %08h", value);
    end
    read_reg(REG_SELFTEST_RESULT, value);
    $display("self-test result %08h", value);
    if (value != 0) begin
      test_errors++;
      $error("self-test result %08h, auxiliary bits %0b, expected 0", value, value[19:17]);
    end
  endtask

  // A bit stuck at 1 in the auxiliary histogram and in the auxiliary RAM of slot 1 fails their
  // self-test and no other
  task automatic aux_selftest_stuck_bit();
    /*verilator no_inline_task*/
    bit [31:0] value;
    short_orbit(80);
    hardware_reset();
    crossings(IDLE_GUARD + 2);
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    do read_reg(REG_STATUS, value); while (value[5] && env.crossing < 100000);
    aux_stuck = 3'b101;
    write_reg(REG_SELFTEST, 32'h1);
    do read_reg(REG_STATUS, value); while (value[ST_SELFTEST_BUSY] && env.crossing < 300000);
    aux_stuck = '0;
    env.selftest_finished();
    if (!value[ST_SELFTEST_DONE]) begin
      test_errors++;
      $error("self-test did not finish, STATUS %08h", value);
    end
    check_reg(REG_SELFTEST_RESULT, (32'h1 << STR_AUX_HIST) | (32'h1 << (STR_SLOT_AUX + 1)),
              "self-test result with stuck bits in the auxiliary histogram and slot 1");
  endtask

  // SOAK
  // K = 128 at the product size with every section on: the CRC word within 400,000 cycles of the nibble's end
  task automatic aux_latency_k128_full_orbit();
    /*verilator no_inline_task*/
    longint unsigned latency;
    int unsigned slots = TB_NUM_SLOTS;
    if (!cfg.randomize() with {
      orbit_len == slots;
      nibble_size == 8;
      afterglow_k == 128;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    cfg.sec_aux = 1;
    cfg.sec_bkg = 1;
    cfg.drift_edges = 1;
    cfg.le_scan_ports = 8'hFF;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.oot_first[p] = 3'd5;
      cfg.oot_last[p] = 3'd7;
    end
    env.sink.stall_permille = 0;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(1);
    latency = env.sink.last_word_cycle - env.nibble_end_cycle[0];
    $display("latency from the end of nibble 0 to its CRC word with every section: %0d cycles (limit 400000)",
             latency);
    if (env.nibble_end_cycle[0] < 0 || env.scoreboard.received == 0 || latency > 400000) begin
      test_errors++;
      $error("latency %0d cycles is above 400000 or was not measured", latency);
    end
  endtask

  // Sink stalled 90% of cycles at the product size with every section on: nothing dropped
  task automatic aux_stall_90_full_orbit();
    /*verilator no_inline_task*/
    int unsigned slots = TB_NUM_SLOTS;
    if (!cfg.randomize() with {
      orbit_len == slots;
      nibble_size == 8;
      afterglow_k == 128;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    cfg.sec_aux = 1;
    cfg.sec_bkg = 1;
    cfg.drift_edges = 1;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.oot_first[p] = 3'd5;
      cfg.oot_last[p] = 3'd7;
    end
    env.digitizer.rate_permille = 500;
    env.sink.stall_permille = 900;
    env.sink.long_stall_permille = 1;
    env.sink.long_stall_cycles = 4000;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(2);
    if (env.nibbles_dropped != 0) begin
      test_errors++;
      $error("%0d nibbles dropped with the sink stalled 90%% of cycles", env.nibbles_dropped);
    end
  endtask

  task automatic run_aux_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "aux_phase_scan": aux_phase_scan();
      "aux_coincidence_correlated": aux_coincidence(1);
      "aux_coincidence_independent": aux_coincidence(0);
      "aux_bcr_early_in_restart_orbit": aux_bcr_early_in_restart_orbit();
      "aux_double_error_restart_and_normal": aux_double_error_restart_and_normal();
      "aux_single_errors": aux_single_errors();
      "aux_filled_bunch_last_slot": aux_filled_last_slot();
      "aux_port_error_last_crossing": aux_port_error_last_crossing();
      "aux_backpressure_two_nibbles": aux_backpressure_two_nibbles();
      "aux_lr1_processing_fault": aux_lr1_processing_fault();
      "aux_section_on_off": aux_section_on_off();
      "aux_sections_refused": aux_sections_refused();
      "aux_registers": aux_registers();
      "aux_slot_ram_errors": aux_slot_ram_errors();
      "aux_selftest_stuck_bit": aux_selftest_stuck_bit();
      "aux_latency_k128_full_orbit": aux_latency_k128_full_orbit();
      "aux_stall_90_full_orbit": aux_stall_90_full_orbit();
      default: known = 0;
    endcase
  endtask
