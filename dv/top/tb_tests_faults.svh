  // FAULT HANDLING TESTS

  typedef enum int {
    FLIP_MU_STATE,
    FLIP_AG_STATE,
    FLIP_SLOT_STATE,
    FLIP_SENDER_STATE,
    FLIP_SENDER_COUNTER,
    FLIP_MU_INTEGRAL,
    FLIP_MU_GAIN,
    FLIP_AG_HISTORY,
    FLIP_AG_PEDESTAL,
    FLIP_SLOT_SKIP,
    FLIP_SLOT_INTEGRAL,
    FLIP_SLOT_BITMAP,
    FLIP_COEF_HANDSHAKE
  } flip_target_e;

  localparam int STRUCK_READOUT_BUNCH = 40;
  localparam int CORRECTION_DELAY = 500;  // cycles after the job start, with the slot in CORRECT

  // One bit of a processing register, flipped between two clock edges
  task automatic flip_register(flip_target_e target, int unsigned index, int unsigned bit_index);
    /*verilator no_inline_task*/
    logic [1023:0] old_value;
    logic [1023:0] new_value;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    @(negedge clk);
    request_flip(FLIP_UNIT_FAULTS, target, index, bit_index, old_value, new_value);
    // A path that no longer names the register can leave it unchanged without a compile error
    if (64'(old_value) === 64'(new_value)) begin
      test_errors++;
      $error("the flip left %s[%0d] at %0h: check its path in ulm_fault_paths.svh", target.name(), index,
             64'(old_value));
    end
    flips_done++;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s[%0d]", cycles, env.crossing, bit_index, target.name(),
             index);
  endtask

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_FAULTS) begin
      case (flip_target_e'(flip_site))
        FLIP_MU_STATE: `TB_SITE_FLIP(`ULM_MU_STATE)
        FLIP_AG_STATE: `TB_SITE_FLIP(`ULM_AG_STATE)
        FLIP_SLOT_STATE: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`ULM_SLOT_STATE(0))
          else `TB_SITE_FLIP(`ULM_SLOT_STATE(1))
        end
        FLIP_SENDER_STATE: `TB_SITE_FLIP(`ULM_SENDER_STATE)
        FLIP_SENDER_COUNTER: `TB_SITE_FLIP(`ULM_SENDER_COUNTER)
        FLIP_MU_INTEGRAL: `TB_SITE_FLIP(`ULM_MU_INTEGRAL(flip_site_index))
        FLIP_MU_GAIN: `TB_SITE_FLIP(`ULM_MU_GAIN(flip_site_index))
        FLIP_AG_HISTORY: `TB_SITE_FLIP(`ULM_AG_HISTORY(flip_site_index))
        FLIP_AG_PEDESTAL: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`ULM_AG_PEDESTAL_SUM)
          else `TB_SITE_FLIP(`ULM_AG_PEDESTAL_COPY)
        end
        FLIP_SLOT_SKIP: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`ULM_SLOT_SKIP(0))
          else `TB_SITE_FLIP(`ULM_SLOT_SKIP(1))
        end
        FLIP_SLOT_INTEGRAL: begin
          if (flip_site_index / 64 == 0) `TB_SITE_FLIP(`ULM_SLOT_INTEGRAL(0, flip_site_index % 64))
          else `TB_SITE_FLIP(`ULM_SLOT_INTEGRAL(1, flip_site_index % 64))
        end
        FLIP_SLOT_BITMAP: begin
          if (flip_site_index == 0) `TB_SITE_FLIP_SCALAR(`ULM_SLOT_BITMAP_BIT(0, flip_site_bit))
          else `TB_SITE_FLIP_SCALAR(`ULM_SLOT_BITMAP_BIT(1, flip_site_bit))
        end
        FLIP_COEF_HANDSHAKE: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`ULM_COEF_HANDSHAKE_COPY(0))
          else if (flip_site_index == 1) `TB_SITE_FLIP(`ULM_COEF_HANDSHAKE_COPY(1))
          else `TB_SITE_FLIP(`ULM_COEF_HANDSHAKE_COPY(2))
        end
        default: ;
      endcase
    end
  end
`endif

  // The bound checkers of the processing path assert progress that a struck unit cannot make, so
  // they pause from the strike until the units are reinitialized at the next nibble boundary.
  bit checkers_paused;

  task automatic pause_processing_checkers();
    /*verilator no_inline_task*/
    $assertoff(0, `ULM_MU_UNIT, `ULM_AG_UNIT, `ULM_FMT_UNIT);
    checkers_paused = 1;
    $display("crossing %0d: processing checkers paused", env.crossing);
  endtask

  // The checkers of the coefficient store and of the accumulator see the handshake that a stall test
  // holds low
  task automatic pause_store_checker();
    /*verilator no_inline_task*/
    $assertoff(0, `ULM_RF_UNIT);
    checkers_paused = 1;
  endtask

  task automatic pause_readout_checker();
    /*verilator no_inline_task*/
    $assertoff(0, `ULM_ACC_UNIT);
    checkers_paused = 1;
  endtask

  task automatic resume_processing_checkers();
    /*verilator no_inline_task*/
    if (!checkers_paused) return;
    $asserton(0, `ULM_MU_UNIT, `ULM_AG_UNIT, `ULM_FMT_UNIT, `ULM_RF_UNIT, `ULM_ACC_UNIT);
    checkers_paused = 0;
    $display("crossing %0d: processing checkers on again", env.crossing);
  endtask

  // COMMON STEPS
  // Two nibbles, then the readout of nibble 1 starts and its processing can be struck
  task automatic fault_run_start();
    /*verilator no_inline_task*/
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);
  endtask

  // Nibble 2 claims a slot with the skip count and must be exact, then the run stops
  task automatic fault_run_end(int unsigned records);
    /*verilator no_inline_task*/
    wait_nibbles(1);
    crossings(2);
    resume_processing_checkers();
    stop_run();
    drain();
    check_matched(records);
  endtask

  task automatic wait_readout_bunch(int unsigned bunch);
    /*verilator no_inline_task*/
    do @(posedge clk); while (!(`ULM_RDO.valid === 1'b1 && `ULM_RDO.bunch == bunch));
  endtask

  task automatic wait_job_start(output int unsigned slot);
    /*verilator no_inline_task*/
    do @(posedge clk); while (`ULM_JOB.start !== 1'b1);
    slot = `ULM_JOB.slot;
  endtask

  // Wait for an orbit of the current nibble, telling whether the held correction still finished
  task automatic count_job_done(int unsigned orbit_index);
    /*verilator no_inline_task*/
    int unsigned done = 0;
    while (!(env.run && env.orbit_in_nibble == orbit_index && env.bunch == 0)) begin
      @(posedge clk);
      if (`ULM_JOB.done === 1'b1) done++;
    end
    $display("crossing %0d: %0d correction jobs reported done while the unit was held", env.crossing, done);
  endtask

  // The struck unit's fault gives its code, and no fault of the other kind is raised. A unit that
  // the first one starves may fault as well, so the count of the expected code is a lower bound.
  task automatic check_unit_fault(bit timeout, string what);
    /*verilator no_inline_task*/
    bit [31:0] value;
    read_reg(REG_EM_COUNTER + 10'(timeout ? EV_TIMEOUT : EV_ILLEGAL), value);
    $display("%s: %0d %s events", what, value, timeout ? "timeout" : "illegal-state");
    if (value == 0) begin
      test_errors++;
      $error("%s: no %s event was counted", what, timeout ? "timeout" : "illegal-state");
    end else env.coverage.sample_event(timeout ? EV_TIMEOUT : EV_ILLEGAL);
    check_event(timeout ? EV_ILLEGAL : EV_TIMEOUT, 0, {what, ", no event of the other kind"});
  endtask

  // An event counter found raised as expected is also sampled for coverage
  task automatic check_event(int code, int unsigned expected, string what);
    /*verilator no_inline_task*/
    bit [31:0] value;
    read_reg(REG_EM_COUNTER + 10'(code), value);
    if (value != expected) begin
      test_errors++;
      $error("%s: register %03h reads %08h, expected %08h", what, REG_EM_COUNTER + 10'(code), value, expected);
    end else begin
      $display("%s: register %03h = %08h", what, REG_EM_COUNTER + 10'(code), value);
      if (value != 0) env.coverage.sample_event(code);
    end
  endtask

  function automatic void report_drop(ulm_nibble struck, bit mu_fault);
    $display("nibble %0d in processing is struck: expected dropped, counted in the next skip count", struck.number);
    env.processing_drop(struck, mu_fault);
  endfunction

  // BCR JUMP AT A NIBBLE BOUNDARY
  // The BCR of orbit N-2 is missing, so the next one is adopted wherever it falls. It comes early in
  // the last orbit, so the jump cuts nibble n short and its next crossing opens nibble n + 1.
  task automatic bcr_jump_at_nibble_boundary();
    /*verilator no_inline_task*/
    int unsigned last_orbit;
    int unsigned early = 10;
    short_orbit(80);
    cfg.bc_offset = 0;
    for (int p = 0; p < TB_PORTS; p++) cfg.port_delay[p] = 0;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    last_orbit = (1 << cfg.nibble_size) - 1;
    wait_nibbles(1);

    wait_position(last_orbit - 1, 10);
    env.commands.bcr_skip_next = 1;
    env.current.bcr_flags[1] = 1;
    env.current.bcr_count++;
    env.coverage.sample_fault(3, 0);

    // The missing BCR's window closes in bunch 39 of the last orbit
    wait_position(last_orbit, 45);
    env.commands.bcr_shift = -int'(early);
    env.adopt_next_bcr = 1;
    env.current.bcr_flags[3] = 1;
    env.current.bcr_count++;
    env.coverage.sample_fault(1, 0);
    wait_nibbles(1);
    $display("nibble %0d: jump at %08h, all invalid %b", env.last_finished.number, env.last_finished.jump_pos,
             env.last_finished.nib_bad);
    if (!env.last_finished.short_orbit) begin
      test_errors++;
      $error("model: the BCR was not adopted as a jump in nibble %0d", env.last_finished.number);
    end else env.coverage.sample_fault(4, 0);

    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(3);
    check_event(EV_BCR_JUMP, 1, "jump events");
    check_event(EV_BCR_MISSING, 1, "missing BCR events");
    check_event(EV_BCR_EARLY, 1, "early BCR events");
  endtask

  // EVENT COUNTERS
  task automatic event_counters_unused_read_zero();
    /*verilator no_inline_task*/
    hardware_reset();
    crossings(IDLE_GUARD + 2);
    for (int code = EV_TIMEOUT; code < 64; code++) begin
      check_event(code, 0, $sformatf("event counter %0d after reset", code));
    end
  endtask

  // PROCESSING FAULTS
  task automatic mu_illegal_state();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_readout_bunch(STRUCK_READOUT_BUNCH);
    flip_register(FLIP_MU_STATE, 0, 0);
    pause_processing_checkers();
    report_drop(struck, 1);
    fault_run_end(2);
    check_unit_fault(0, "illegal state of the mu unit");
  endtask

  // Nibble 0's record is held in SEND by the sink while nibble 1 is struck and through the reinit at
  // the next boundary, and must still go out whole
  task automatic mu_illegal_state_while_sending();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    short_orbit(80);
    env.sink.hold = 1;
    fault_run_start();
    struck = env.last_finished;
    wait_readout_bunch(STRUCK_READOUT_BUNCH);
    if (m_axis_tvalid !== 1'b1 || env.scoreboard.received != 0) begin
      test_errors++;
      $error("nibble 0's record is not held in the sender at the strike (%0d records received)",
             env.scoreboard.received);
    end
    flip_register(FLIP_MU_STATE, 0, 0);
    pause_processing_checkers();
    report_drop(struck, 1);
    wait_nibbles(1);
    crossings(2 * cfg.orbit_len);
    resume_processing_checkers();
    env.sink.hold = 0;
    stop_run();
    drain();
    check_matched(2);
    check_unit_fault(0, "illegal state of the mu unit with a record being sent");
  endtask

  // Struck between readouts: nothing is dropped and the event is only counted
  task automatic mu_illegal_state_idle();
    /*verilator no_inline_task*/
    short_orbit(80);
    fault_run_start();
    wait_position(MID_ORBIT, 0);
    flip_register(FLIP_MU_STATE, 0, 0);
    pause_processing_checkers();
    fault_run_end(3);
    check_unit_fault(0, "illegal state of the idle mu unit");
  endtask

  // The readout words and its end stop reaching the mu unit until the restart orbit ends, so the unit
  // waits for words that never come. Holding the words alone would end the readout short, which the
  // unit reports as an illegal combination.
  task automatic mu_stall_timeout();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_readout_bunch(STRUCK_READOUT_BUNCH);
    @(negedge clk);
    hold_low(HOLD_READOUT);
    struck.readout_cut = 1;
    pause_processing_checkers();
    pause_readout_checker();
    report_drop(struck, 1);
    while (env.orbit_in_nibble < 2) @(posedge clk);
    @(negedge clk);
    release_hold(HOLD_READOUT);
    fault_run_end(2);
    check_unit_fault(1, "mu unit stalled");
  endtask

  task automatic afterglow_illegal_state();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    clocks(CORRECTION_DELAY);
    flip_register(FLIP_AG_STATE, 0, 0);
    pause_processing_checkers();
    report_drop(struck, 0);
    fault_run_end(2);
    check_unit_fault(0, "illegal state of the afterglow unit");
  endtask

  // Coefficient loads of the afterglow unit are never acknowledged, from the readout of the struck
  // nibble until late in the next one. Holding the slot read valid instead does not stall the unit,
  // because it takes slot data at a fixed latency.
  task automatic afterglow_stall_timeout();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    @(negedge clk);
    hold_low(HOLD_COEF_AG_ACK);
    pause_processing_checkers();
    pause_store_checker();
    report_drop(struck, 0);
    count_job_done((1 << cfg.nibble_size) - 4);
    @(negedge clk);
    release_hold(HOLD_COEF_AG_ACK);
    fault_run_end(2);
    check_unit_fault(1, "afterglow unit stalled");
  endtask

  task automatic slot_illegal_state();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    clocks(CORRECTION_DELAY);
    flip_register(FLIP_SLOT_STATE, slot, 0);
    pause_processing_checkers();
    report_drop(struck, 0);
    fault_run_end(2);
    check_unit_fault(0, "illegal state of the slot in correction");
  endtask

  // The correction never reports done, so the slot stays in CORRECT
  task automatic slot_stall_timeout();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    @(negedge clk);
    hold_low(HOLD_JOB_DONE);
    pause_processing_checkers();
    report_drop(struck, 0);
    wait_position((1 << cfg.nibble_size) - 4, 0);
    @(negedge clk);
    release_hold(HOLD_JOB_DONE);
    fault_run_end(2);
    check_unit_fault(1, "slot stalled in correction");
  endtask

  // The record of nibble 1 is struck after this many words have left
  task automatic sender_fault(flip_target_e target, int unsigned bit_index);
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned sent = 30;
    short_orbit(80);
    env.sink.stall_permille = 0;
    fault_run_start();
    struck = env.last_finished;
    while (!(env.sink.words.size() >= sent && env.sink.words[1] == struck.number)) @(posedge clk);
    flip_register(target, 0, bit_index);
    pause_processing_checkers();
    env.sender_fault(struck);
    fault_run_end(2);
    if (env.scoreboard.ended_early != 1) begin
      test_errors++;
      $error("%0d records ended early as the sender fault requires, expected 1", env.scoreboard.ended_early);
    end
  endtask

  task automatic sender_illegal_state();
    /*verilator no_inline_task*/
    sender_fault(FLIP_SENDER_STATE, 0);
    check_unit_fault(0, "illegal state of the sender");
  endtask

  task automatic sender_counter_parity();
    /*verilator no_inline_task*/
    sender_fault(FLIP_SENDER_COUNTER, 2);
    check_event(EV_PARITY, 1, "sender counter parity");
    check_event(EV_ILLEGAL, 0, "sender counter parity, illegal states");
  endtask

  // WORKING-STATE PARITY
  // The struck nibble keeps its record, flagged as the spec requires, and nothing is dropped
  task automatic parity_run_end(string what, int unsigned parity_events = 1);
    /*verilator no_inline_task*/
    fault_run_end(3);
    check_event(EV_PARITY, parity_events, what);
    check_event(EV_TIMEOUT, 0, "no timeout");
    check_event(EV_ILLEGAL, 0, "no illegal state");
  endtask

  task automatic mu_integral_parity();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned group = 16;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_readout_bunch(STRUCK_READOUT_BUNCH);
    flip_register(FLIP_MU_INTEGRAL, group, 3);
    struck.parity_flag = 1;
    struck.mu_poison[group] = 1;
    env.repredict(struck);
    parity_run_end("mu integral parity");
  endtask

  task automatic gain_parity();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned group = 8;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_readout_bunch(STRUCK_READOUT_BUNCH);
    flip_register(FLIP_MU_GAIN, group, 12);
    struck.parity_flag = 1;
    struck.gain_group = group;
    struck.gain_bunch = STRUCK_READOUT_BUNCH;
    struck.gain_window = 8;
    env.repredict(struck);
    parity_run_end("gain parity");
  endtask

  // With K = 128 every history word is read in each step of the last pass
  task automatic afterglow_history_parity();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    short_orbit(80);
    cfg.afterglow_k = 128;
    for (int k = 1; k <= 128; k++) cfg.h[k] = 16'($urandom_range(0, 1500) >> (k > 4 ? 3 : 0));
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    clocks(150 * 32);
    if (`ULM_JOB.busy !== 1'b1) begin
      test_errors++;
      $error("the correction ended before the history was struck");
    end
    flip_register(FLIP_AG_HISTORY, 37, 5);
    struck.series_bad[0] = 1;
    void'(tpl_repredict(struck));
    // the series event, and the pedestal event when an empty bunch took the series
    parity_run_end("afterglow history parity", struck.ag_parity ? 2 : 1);
  endtask

  // Copy 0 is the pedestal sum that the dividers read, copy 1 the sum kept for the compare
  task automatic afterglow_pedestal_mismatch(int unsigned copy);
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    short_orbit(80);
    cfg.afterglow_k = 16;
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    clocks(150 * 8);
    if (`ULM_JOB.busy !== 1'b1) begin
      test_errors++;
      $error("the correction ended before the pedestal was struck");
    end
    flip_register(FLIP_AG_PEDESTAL, copy, 3);
    struck.parity_flag = 1;
    struck.ag_parity = 1;
    env.repredict(struck);
    parity_run_end($sformatf("afterglow pedestal copy %0d", copy));
  endtask

  task automatic slot_header_parity();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    clocks(CORRECTION_DELAY);
    flip_register(FLIP_SLOT_SKIP, slot, 1);
    struck.header_word = 5;
    env.repredict(struck);
    parity_run_end("slot header parity");
  endtask

  task automatic slot_integral_parity();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    int unsigned word = 2 * 24;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    clocks(CORRECTION_DELAY);
    flip_register(FLIP_SLOT_INTEGRAL, 64 * slot + word, 7);
    $display("mu integral %0d of nibble %0d is %08h before the strike", word / 2, struck.number,
             env.model.mu_integral[word/2]);
    struck.integral_word = word;
    env.repredict(struck);
    parity_run_end("slot integral parity");
  endtask

  // A bitmap word that fails is sent as all ones below L. The correction rewrites the bitmap, so the
  // word is struck after the job ends.
  task automatic slot_bitmap_parity();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    int unsigned word = 1;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    do @(posedge clk); while (`ULM_JOB.done !== 1'b1);
    flip_register(FLIP_SLOT_BITMAP, slot, 32 * word + 9);
    struck.bitmap_word = word;
    env.repredict(struck);
    parity_run_end("slot bitmap parity");
  endtask

  task automatic run_fault_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "bcr_jump_at_nibble_boundary": bcr_jump_at_nibble_boundary();
      "event_counters_unused_read_zero": event_counters_unused_read_zero();
      "mu_illegal_state": mu_illegal_state();
      "mu_illegal_state_idle": mu_illegal_state_idle();
      "mu_illegal_state_while_sending": mu_illegal_state_while_sending();
      "mu_stall_timeout": mu_stall_timeout();
      "afterglow_illegal_state": afterglow_illegal_state();
      "afterglow_stall_timeout": afterglow_stall_timeout();
      "slot_illegal_state": slot_illegal_state();
      "slot_illegal_state_counted_once": slot_illegal_state_counted_once();
      "slot_stall_timeout": slot_stall_timeout();
      "sender_illegal_state": sender_illegal_state();
      "sender_counter_parity": sender_counter_parity();
      "mu_integral_parity": mu_integral_parity();
      "gain_parity": gain_parity();
      "afterglow_history_parity": afterglow_history_parity();
      "afterglow_pedestal_sum_mismatch": afterglow_pedestal_mismatch(0);
      "afterglow_pedestal_copy_mismatch": afterglow_pedestal_mismatch(1);
      "slot_header_parity": slot_header_parity();
      "slot_integral_parity": slot_integral_parity();
      "slot_bitmap_parity": slot_bitmap_parity();
      default: found = 0;
    endcase
  endtask
