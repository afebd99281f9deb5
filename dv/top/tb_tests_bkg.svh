  // BACKGROUND COUNTER TESTS

  typedef enum int {
    BKG_STRIKE_SUM,  // counter sum, index bank * 32 + group
    BKG_STRIKE_PARITY,
    BKG_STRIKE_SLOT_SUM,  // sum held in a record slot, index slot * 32 + group
    BKG_STRIKE_SLOT_PARITY
  } bkg_strike_e;

  localparam int BKG_STRIKE_ORBIT = 6;
  localparam int BKG_STRIKE_BUNCH = 20;
  localparam int BKG_HANDOVER_STRIKE_BUNCH = 8;  // well before the last group is handed over

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_BKG) begin
      int unsigned group;
      bit upper;
      group = flip_site_index % TB_GROUPS;
      upper = flip_site_index >= TB_GROUPS;
      case (bkg_strike_e'(flip_site))
        BKG_STRIKE_SUM: begin
          if (upper) `TB_SITE_FLIP(`ULM_BKG_SUM(1, group))
          else `TB_SITE_FLIP(`ULM_BKG_SUM(0, group))
        end
        BKG_STRIKE_PARITY: begin
          if (upper) `TB_SITE_FLIP_SCALAR(`ULM_BKG_PARITY(1, group))
          else `TB_SITE_FLIP_SCALAR(`ULM_BKG_PARITY(0, group))
        end
        BKG_STRIKE_SLOT_SUM: begin
          if (upper) `TB_SITE_FLIP(`ULM_SLOT_BKG_SUM(1, group))
          else `TB_SITE_FLIP(`ULM_SLOT_BKG_SUM(0, group))
        end
        default: begin
          if (upper) `TB_SITE_FLIP_SCALAR(`ULM_SLOT_BKG_PARITY(1, group))
          else `TB_SITE_FLIP_SCALAR(`ULM_SLOT_BKG_PARITY(0, group))
        end
      endcase
    end
  end
`endif

  function automatic bit [31:0] bkg_counter_sum(int unsigned bank, int unsigned group);
`ifdef ULM_TB_NO_FAULTS
    return 'x;
`else
    return bank == 0 ? `ULM_BKG_SUM(0, group) : `ULM_BKG_SUM(1, group);
`endif
  endfunction

  function automatic bit [31:0] bkg_slot_sum(int unsigned slot, int unsigned group);
`ifdef ULM_TB_NO_FAULTS
    return 'x;
`else
    return slot == 0 ? `ULM_SLOT_BKG_SUM(0, group) : `ULM_SLOT_BKG_SUM(1, group);
`endif
  endfunction

  // One bit flipped at the negedge of a free phase, where no unit acts
  task automatic bkg_strike(bkg_strike_e target, int unsigned index, int unsigned bit_index);
    /*verilator no_inline_task*/
    logic [1023:0] old_value;
    logic [1023:0] new_value;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    next_free_phase();
    request_flip(FLIP_UNIT_BKG, target, index, bit_index, old_value, new_value);
    if (32'(old_value) === 32'(new_value)) begin
      test_errors++;
      $error("the flip left %s[%0d] at %0h: check its path in ulm_fault_paths.svh", target.name(), index,
             32'(old_value));
    end
    flips_done++;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s[%0d], %0h to %0h", cycles, env.crossing, bit_index,
             target.name(), index, 32'(old_value), 32'(new_value));
  endtask

  // SETTINGS
  // Edges drift from each port's phase over the bins, and random hits fall in any bin. The out-of-time
  // windows differ per port, port 6 keeps an empty one, and one group shares channels with another.
  task automatic bkg_stimulus();
    /*verilator no_inline_task*/
    cfg.sec_bkg = 1;
    cfg.drift_edges = 1;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.phase_offset[p] = p % 4;
      cfg.oot_first[p] = 3'($urandom_range(3, 6));
      cfg.oot_last[p] = 3'd7;
    end
    cfg.oot_first[6] = 3'd6;
    cfg.oot_last[6] = 3'd2;
    cfg.group_mask[9] = cfg.group_mask[9] | cfg.group_mask[8];
    env.digitizer.rate_permille = 60;
  endtask

  task automatic bkg_settings(int unsigned length = 80);
    /*verilator no_inline_task*/
    short_orbit(length);
    bkg_stimulus();
    $display("%s", cfg.describe());
  endtask

  // RECORD CHECKS
  function automatic int unsigned bkg_section_first(word_q_t words);
    int unsigned length = words[3][12:0];
    return REC_HEADER_WORDS + length + (length + 31) / 32 + 2 * TB_GROUPS +
           (words[0][SECTION_AUX] ? REC_AUX_WORDS * length : 0);
  endfunction

  // Every record kept has the sections asked for and its length, and the sums with the section on are
  // not all zero, so the stimulus reached the counters
  task automatic check_bkg_kept(int unsigned count, bit with_aux, bit with_bkg);
    /*verilator no_inline_task*/
    int unsigned seen = 0;
    foreach (env.kept[i]) begin
      int unsigned length;
      int unsigned first;
      longint total = 0;
      if (env.kept[i].size() <= REC_HEADER_WORDS) continue;
      seen++;
      length = env.kept[i][3][12:0];
      if (env.kept[i][0][SECTION_AUX] != with_aux || env.kept[i][0][SECTION_BKG] != with_bkg ||
          env.kept[i].size() != ulm_model::record_length(length, with_aux, with_bkg)) begin
        test_errors++;
        $error("record %0d has %0d words and format word %08h, expected %0d words with aux %b and bkg %b",
               env.kept[i][1], env.kept[i].size(), env.kept[i][0], ulm_model::record_length(length, with_aux, with_bkg),
               with_aux, with_bkg);
        continue;
      end
      if (!with_bkg) continue;
      first = bkg_section_first(env.kept[i]);
      for (int g = 0; g < TB_GROUPS; g++) if (env.kept[i][first+g] != BKG_POISON) total += env.kept[i][first+g];
      $display("record %0d: background sums of groups 0 to 3 %0d %0d %0d %0d, all groups %0d", env.kept[i][1],
               env.kept[i][first], env.kept[i][first+1], env.kept[i][first+2], env.kept[i][first+3], total);
      if (total == 0) begin
        test_errors++;
        $error("record %0d: every background sum is 0", env.kept[i][1]);
      end
    end
    if (seen < count) begin
      test_errors++;
      $error("%0d records received, expected at least %0d", seen, count);
    end
  endtask

  // The running bank against the model's sums so far, which lead it by the crossings in the pipeline
  task automatic show_counter_bank(string what);
    /*verilator no_inline_task*/
    int unsigned bank;
    bit [31:0] largest = 0;
    int unsigned group = 0;
    if (env.current == null) return;
    bank = env.current.number % 2;
    for (int g = 0; g < TB_GROUPS; g++) begin
      bit [31:0] value = bkg_counter_sum(bank, g);
      if (value > largest) begin
        largest = value;
        group = g;
      end
    end
    $display("%s: crossing %0d, counter bank %0d, largest sum %0d in group %0d, the model's sum there %0d", what,
             env.crossing, bank, largest, group, env.current.bkg_sum[group]);
  endtask

  task automatic bkg_quiet_events(int unsigned parity_events, string what);
    /*verilator no_inline_task*/
    check_event(EV_PARITY, parity_events, what);
    check_event(EV_TIMEOUT, 0, "no timeout");
    check_event(EV_ILLEGAL, 0, "no illegal state");
  endtask

  // NORMAL OPERATION
  // Port 2 has a parity error in mid-nibble, so its groups count nothing until it rejoins
  task automatic bkg_records_exact();
    /*verilator no_inline_task*/
    bkg_settings();
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(BKG_STRIKE_ORBIT, BKG_STRIKE_BUNCH);
    show_counter_bank("mid-nibble");
    env.digitizer.parity_fault_at[2] = env.crossing + 70;
    wait_nibbles(3);
    stop_run();
    drain();
    check_matched(3);
    check_bkg_kept(3, 0, 1);
    check_event(EV_PORT_PARITY, 1, "port parity error");
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // One run per setting of the two section bits; with the section off the record keeps its old length
  task automatic bkg_run_once(bit aux, bit bkg, int unsigned records);
    /*verilator no_inline_task*/
    int unsigned matched_before = env.scoreboard.matched;
    cfg.sec_aux = aux;
    cfg.sec_bkg = bkg;
    write_reg(REG_RECORD_SECTIONS, cfg.sections());
    check_reg(REG_RECORD_SECTIONS, cfg.sections(), "record sections");
    env.kept.delete();
    start_run();
    wait_nibbles(records);
    stop_run();
    drain();
    check_bkg_kept(records, aux, bkg);
    if (env.scoreboard.matched < matched_before + records) begin
      test_errors++;
      $error("%0d records matched with aux %b and bkg %b, expected %0d", env.scoreboard.matched - matched_before,
             aux, bkg, records);
    end
  endtask

  task automatic bkg_section_on_off();
    /*verilator no_inline_task*/
    bkg_settings();
    cfg.sec_bkg = 0;
    env.keep_records = 1;
    hardware_reset();
    configure();
    bkg_run_once(0, 0, 1);
    bkg_run_once(0, 1, 2);
    bkg_run_once(0, 0, 1);
    bkg_run_once(1, 1, 1);
    bkg_run_once(1, 0, 1);
    bkg_run_once(0, 1, 1);
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // L = 3564 is no multiple of 32, so the section follows a partial untrusted word. One nibble of 16
  // orbits already takes 684,000 cycles.
  task automatic bkg_orbit3564_n4();
    /*verilator no_inline_task*/
    int unsigned length = 3564;
    if (TB_NUM_SLOTS < length) begin
      test_errors++;
      $error("L = %0d needs the %0d-slot build, this one has %0d slots", length, 4096, TB_NUM_SLOTS);
      return;
    end
    scan_settings(length, NSIZE_SCAN_MIN, 0);
    bkg_stimulus();
    $display("%s", cfg.describe());
    env.keep_records = 1;
    hardware_reset();

    // Only the gains are loaded, to keep the set-up short. The filling mask and h stay cleared, as the
    // model has them.
    crossings(IDLE_GUARD + 2);
    env.push_config(0);
    for (int i = 0; i < TB_GROUPS / 2; i++) env.push_write(REG_COEF_GAIN + i, {cfg.gain[2*i+1], cfg.gain[2*i]});
    while (!env.commands.idle()) @(posedge clk);
    env.commands.bcr_enable = 1;
    crossings(3 * cfg.orbit_len + 70);
    check_reg(REG_ORBIT_LEN, cfg.orbit_len, "orbit length");
    check_reg(REG_NIBBLE_SIZE, cfg.nibble_size, "nibble size");
    start_run();
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(1);
    check_bkg_kept(1, 0, 1);
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // The BCR of the orbit before the last is missing, and the next one comes early in the last orbit.
  // Its jump makes the next crossing an orbit start after a marked crossing, so the nibble runs one
  // orbit long and its sums count every crossing of it.
  task automatic bkg_bcr_jump_marked();
    /*verilator no_inline_task*/
    int unsigned last_orbit;
    int unsigned early = 10;
    bkg_settings();
    cfg.bc_offset = 0;
    for (int p = 0; p < TB_PORTS; p++) cfg.port_delay[p] = 0;
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    last_orbit = (1 << cfg.nibble_size) - 1;
    wait_nibbles(1);
    wait_position(last_orbit - 1, 10);
    env.commands.bcr_skip_next = 1;
    env.current.bcr_flags[1] = 1;
    env.current.bcr_count++;
    wait_position(last_orbit, 45);
    env.commands.bcr_shift = -int'(early);
    env.adopt_next_bcr = 1;
    env.current.bcr_flags[3] = 1;
    env.current.bcr_count++;
    wait_nibbles(1);
    $display("nibble %0d: %0d crossings, %0d in %0d whole orbits", env.last_finished.number,
             env.last_finished.crossings, cfg.orbit_len << cfg.nibble_size, 1 << cfg.nibble_size);
    if (!env.last_finished.short_orbit || env.last_finished.crossings <= cfg.orbit_len << cfg.nibble_size) begin
      test_errors++;
      $error("model: nibble %0d did not run one orbit long after the jump", env.last_finished.number);
    end
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(3);
    check_bkg_kept(3, 0, 1);
    check_event(EV_BCR_JUMP, 1, "jump events");
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // A step in a restart orbit acts at the start of orbit 1 and opens the bank that the readout's
  // hand-over has just cleared. The nibble read out keeps its sums, the abandoned one sends none.
  task automatic bkg_scan_step_after_restart();
    /*verilator no_inline_task*/
    ulm_frame frame;
    scan_settings(80, NSIZE_SCAN_MIN, $urandom_range(0, 16));
    bkg_stimulus();
    $display("%s", cfg.describe());
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    step_in_orbit(0, 39, 16'h0B01, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step in the restart orbit");
    wait_nibbles(1);
    step_in_orbit(0, env.dut_orbit_len - 1, 16'h0B02, frame);
    check_step_acted(frame.last_crossing + 1, "step on the last crossing of the restart orbit");
    wait_nibbles(2);
    scan_end(4);
    check_bkg_kept(4, 0, 1);
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // One soft reset in mid-nibble, one sent in a restart orbit that acts at the start of orbit 1
  task automatic bkg_soft_reset_in_traffic();
    /*verilator no_inline_task*/
    bkg_settings();
    env.sink.stall_permille = 200;
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(5, 30);
    random_fast(OPC_SOFT_RESET);
    wait_nibbles(1);
    wait_position(0, 10);
    random_fast(OPC_SOFT_RESET);
    wait_position(2, 0);
    if (env.soft_resets_acted != 2) begin
      test_errors++;
      $error("model: %0d soft resets acted, expected 2", env.soft_resets_acted);
    end
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(2);
    check_bkg_kept(2, 0, 1);
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // The run stops in mid-nibble, and the first nibble of the next run starts its bank afresh
  task automatic bkg_run_stop_mid_nibble();
    /*verilator no_inline_task*/
    bkg_settings();
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(7, 33);
    stop_run();
    crossings(3 * cfg.orbit_len);
    start_run();
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    check_bkg_kept(3, 0, 1);
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // A hardware reset during nibble 0, whose bank the first nibble after the reset takes again
  task automatic bkg_hw_reset_in_traffic();
    /*verilator no_inline_task*/
    bkg_settings();
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_position(BKG_STRIKE_ORBIT, 33);
    show_counter_bank("before the hardware reset");
    hardware_reset();
    env.kept.delete();
    run_records(2);
    check_bkg_kept(2, 0, 1);
    bkg_quiet_events(0, "no working-state parity event");
  endtask

  // PARITY OF THE COUNTER SUMS
  // A flip in the running bank fails the next addition: the struck nibble's sum is sent as BKG_POISON
  // with its map's parity bit, and the next nibble of that bank is exact.
  task automatic bkg_counter_parity(int unsigned bank, bkg_strike_e target);
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned group = bank == 0 ? 13 : 22;
    bkg_settings();
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    if (env.current.number % 2 != bank) wait_nibbles(1);
    wait_position(BKG_STRIKE_ORBIT, BKG_STRIKE_BUNCH);
    struck = env.current;
    show_counter_bank("before the strike");
    bkg_strike(target, TB_GROUPS * bank + group, target == BKG_STRIKE_SUM ? 4 : 0);
    struck.bkg_poison[group] = 1;
    struck.parity_flag = 1;
    wait_nibbles(3);
    stop_run();
    drain();
    check_matched(4);
    check_bkg_kept(4, 0, 1);
    bkg_quiet_events(1, $sformatf("parity of a sum of counter bank %0d", bank));
  endtask

  // The ended nibble's bank is struck in the restart orbit before its last group is handed over, so
  // that sum goes out as BKG_POISON and the ended nibble's map gets the parity bit
  task automatic bkg_handover_parity();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned group = TB_GROUPS - 1;
    int unsigned bank;
    bkg_settings();
    env.keep_records = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);
    struck = env.last_finished;
    bank = struck.number % 2;
    wait_position(0, BKG_HANDOVER_STRIKE_BUNCH);
    bkg_strike(BKG_STRIKE_PARITY, TB_GROUPS * bank + group, 0);
    struck.bkg_poison[group] = 1;
    struck.parity_flag = 1;
    env.repredict(struck);
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(4);
    check_bkg_kept(4, 0, 1);
    bkg_quiet_events(1, "parity of a sum at its hand-over");
  endtask

  // PARITY OF THE SUMS HELD IN A RECORD SLOT
  // The struck nibble's correction has started, so every sum has arrived. It claims slot 0, or slot 1
  // while the sink holds nibble 0's record in slot 0. The sum goes out as BKG_POISON with trailer bit
  // 28, its event reaches the counters only, and the next record is exact.
  task automatic bkg_slot_parity(int unsigned slot, bkg_strike_e target);
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned group = slot == 0 ? 5 : 19;
    int unsigned found;
    bit [31:0] held;
    bkg_settings();
    env.keep_records = 1;
    env.sink.hold = slot == 1;
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(found);
    if (found != slot) begin
      test_errors++;
      $error("nibble %0d is corrected in slot %0d, the test strikes slot %0d", struck.number, found, slot);
    end
    held = bkg_slot_sum(slot, group);
    if (held != struck.bkg_word(group)) begin
      test_errors++;
      $error("slot %0d holds sum %08h of group %0d for nibble %0d, expected %08h", slot, held, group, struck.number,
             struck.bkg_word(group));
    end
    bkg_strike(target, TB_GROUPS * slot + group, target == BKG_STRIKE_SLOT_SUM ? 9 : 0);
    struck.bkg_slot_poison[group] = 1;
    env.repredict(struck);
    env.sink.hold = 0;
    parity_run_end($sformatf("parity of a sum held in slot %0d", slot));
    check_bkg_kept(3, 0, 1);
  endtask

  task automatic run_bkg_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "bkg_records_exact": bkg_records_exact();
      "bkg_section_on_off": bkg_section_on_off();
      "bkg_orbit3564_n4": bkg_orbit3564_n4();
      "bkg_bcr_jump_marked": bkg_bcr_jump_marked();
      "bkg_scan_step_after_restart": bkg_scan_step_after_restart();
      "bkg_soft_reset_in_traffic": bkg_soft_reset_in_traffic();
      "bkg_run_stop_mid_nibble": bkg_run_stop_mid_nibble();
      "bkg_hw_reset_in_traffic": bkg_hw_reset_in_traffic();
      "bkg_counter_parity_bank0": bkg_counter_parity(0, BKG_STRIKE_SUM);
      "bkg_counter_parity_bank1": bkg_counter_parity(1, BKG_STRIKE_SUM);
      "bkg_counter_parity_bit_bank1": bkg_counter_parity(1, BKG_STRIKE_PARITY);
      "bkg_handover_parity": bkg_handover_parity();
      "bkg_slot_parity_slot0": bkg_slot_parity(0, BKG_STRIKE_SLOT_SUM);
      "bkg_slot_parity_slot1": bkg_slot_parity(1, BKG_STRIKE_SLOT_SUM);
      "bkg_slot_parity_bit_slot0": bkg_slot_parity(0, BKG_STRIKE_SLOT_PARITY);
      default: known = 0;
    endcase
  endtask
