  // SCAN MODE

  // The BCR takes bunches 0 to 7, so a step can end anywhere from bunch 39 to the last crossing
  localparam int SCAN_BC_OFFSET = 8;
  localparam int STEP_LENGTH = 32;

  int unsigned scan_flips_sent;

  // The settings are drawn at n = 8, which the constraints allow without scan mode
  task automatic scan_settings(int unsigned length, int unsigned size, int unsigned depth);
    /*verilator no_inline_task*/
    if (!cfg.randomize() with {
      orbit_len == length;
      nibble_size == 8;
      afterglow_k == depth;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    cfg.scan_mode = 1;
    cfg.nibble_size = size;
    cfg.bc_offset = SCAN_BC_OFFSET;
  endtask

  task automatic scan_begin(int unsigned length, int unsigned size, int unsigned depth);
    /*verilator no_inline_task*/
    scan_settings(length, size, depth);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    check_reg(REG_SCAN_CONTROL, 32'h1, "scan mode");
    start_run();
  endtask

  function automatic int unsigned orbits_per_nibble();
    return 1 << env.dut_nibble_size;
  endfunction

  // A step whose last bit falls on `last_bunch` of orbit `orbit_index` of the running nibble
  task automatic step_in_orbit(int unsigned orbit_index, int unsigned last_bunch, bit [STEP_W-1:0] number,
                               output ulm_frame frame, input int flip = -1);
    /*verilator no_inline_task*/
    longint target = env.current.first_crossing + longint'(orbit_index) * env.dut_orbit_len + last_bunch;
    step_at(target, number, frame, flip);
  endtask

  task automatic step_at(longint target, bit [STEP_W-1:0] number, output ulm_frame frame, input int flip = -1);
    /*verilator no_inline_task*/
    frame = ulm_frame::scan_step(number, flip);
    frame.free_position = 1;
    frame.not_before = target - STEP_LENGTH + 1;
    if (frame.not_before <= env.crossing) begin
      test_errors++;
      $error("a step cannot end in crossing %0d any more (now %0d)", target, env.crossing);
      return;
    end
    env.commands.push(frame);
    wait_sent(frame, "step frame", int'(target - env.crossing) + 100);
    if (frame.last_crossing != target) begin
      test_errors++;
      $error("the step ended in crossing %0d, expected %0d", frame.last_crossing, target);
    end
    if (flip >= 0) scan_flips_sent++;
  endtask

  // The step must have acted at the orbit start in crossing `expected`
  task automatic check_step_acted(longint expected, string what);
    /*verilator no_inline_task*/
    while (env.crossing < expected + 1) @(posedge clk);
    if (env.step_act_crossing != expected) begin
      test_errors++;
      $error("%s: the step acted at the orbit start in crossing %0d, expected %0d", what, env.step_act_crossing,
             expected);
    end
  endtask

  // The crossing with bunch `last_bunch` in the orbit after this one
  function automatic longint bunch_of_next_orbit(int unsigned last_bunch);
    return env.crossing - env.bunch + env.dut_orbit_len + last_bunch;
  endfunction

  function automatic longint next_orbit_start(longint after);
    longint first = env.current != null ? env.current.first_crossing : env.crossing - env.bunch;
    longint offset = after - first;
    return first + (offset / env.dut_orbit_len + 1) * env.dut_orbit_len;
  endfunction

  // SCAN_STATUS as the model sees it when the read captures the register
  task automatic check_scan_status(string what);
    /*verilator no_inline_task*/
    ulm_frame frame = ulm_frame::read(cfg.chip_id, REG_SCAN_STATUS);
    bit [31:0] expected;
    env.commands.push(frame);
    wait_sent(frame, "SCAN_STATUS read", 4 * env.dut_orbit_len);
    expected = env.scan_status();
    while (!frame.readback_done && env.crossing < frame.last_crossing + RDBK_DELAY + RDBK_BITS + 2) begin
      @(posedge clk);
    end
    if (!frame.readback_done || frame.readback != expected) begin
      test_errors++;
      $error("%s: SCAN_STATUS reads %08h (read-back %b), expected %08h", what, frame.readback, frame.readback_done,
             expected);
    end else $display("%s: SCAN_STATUS = %08h", what, frame.readback);
  endtask

  task automatic check_scan_counters();
    /*verilator no_inline_task*/
    check_reg(REG_EM_COUNTER + EV_SCAN_OPEN, env.scan_opens, "EV_SCAN_OPEN");
    check_reg(REG_EM_COUNTER + EV_STEP_UNCERTAIN, env.uncertain_events, "EV_STEP_UNCERTAIN");
    check_counter(RFC_STEP_IGNORED, env.steps_ignored, "steps ignored");
    check_counter(RFC_CMD_OPCODE, env.decoder.opcode_errors, "frames flushed at the opcode");
    check_counter(RFC_CMD_PARITY, env.decoder.parity_errors, "frames flushed at a marker, pad or parity");
    check_counter(RFC_WRITE_REFUSED, env.writes_refused, "refused writes");
    check_scan_status("scan word at the end");
    if (env.scan_opens != 0) env.coverage.sample_event(EV_SCAN_OPEN);
    if (env.uncertain_events != 0) env.coverage.sample_event(EV_STEP_UNCERTAIN);
  endtask

  task automatic scan_end(int unsigned records);
    /*verilator no_inline_task*/
    stop_run();
    drain();
    check_matched(records);
    check_scan_counters();
    $display("steps acted %0d (%0d at a boundary), nibbles opened in scan mode %0d, flushes in scan mode %0d",
             env.steps_acted, env.step_boundaries, env.scan_opens, env.scan_flushes);
  endtask

  // STEP POSITIONS
  // A step alone in orbit 5, two in one orbit of which the second replaces the first, one with an ECR
  // and one with a nibble start
  task automatic scan_step_ordinary_orbit();
    /*verilator no_inline_task*/
    ulm_frame frame;
    int unsigned acted;
    scan_begin(80, 4, $urandom_range(0, 16));
    wait_nibbles(1);
    step_in_orbit(5, 39, 16'h0101, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step in orbit 5");
    wait_position(3, 50);
    check_scan_status("after the first step");

    acted = env.steps_acted;
    step_in_orbit(6, 39, 16'h0111, frame);
    step_in_orbit(6, 71, 16'h0112, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "second step of one orbit");
    if (env.steps_acted != acted + 1 || env.step_number != 16'h0112) begin
      test_errors++;
      $error("two steps in one orbit: %0d acted, step number %04h", env.steps_acted - acted, env.step_number);
    end
    wait_position(2, 50);
    check_scan_status("after two steps in one orbit");

    step_in_orbit(6, 39, 16'h0202, frame);
    env.commands.push(ulm_frame::fast(OPC_ECR));
    check_step_acted(next_orbit_start(frame.last_crossing), "step with an ECR");
    step_in_orbit(7, 39, 16'h0303, frame);
    env.commands.push(ulm_frame::fast(OPC_NIBBLE_START));
    check_step_acted(next_orbit_start(frame.last_crossing), "step with a nibble start");
    wait_nibbles(2);
    scan_end(2);
  endtask

  // The last orbit's step abandons the ended nibble at the boundary
  task automatic scan_step_last_orbit();
    /*verilator no_inline_task*/
    ulm_frame frame;
    int unsigned boundaries;
    scan_begin(80, 5, $urandom_range(0, 16));
    wait_nibbles(1);
    boundaries = env.step_boundaries;
    step_in_orbit(orbits_per_nibble() - 1, 39, 16'h8001, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step in the last orbit");
    if (env.step_boundaries != boundaries + 1) begin
      test_errors++;
      $error("the step in the last orbit did not act at the boundary");
    end
    wait_nibbles(2);
    scan_end(2);
  endtask

  task automatic scan_step_last_crossing();
    /*verilator no_inline_task*/
    ulm_frame frame;
    int unsigned boundaries;
    scan_begin(80, 7, $urandom_range(0, 16));
    wait_nibbles(1);
    boundaries = env.step_boundaries;
    step_in_orbit(orbits_per_nibble() - 1, env.dut_orbit_len - 1, 16'hFFFE, frame);
    check_step_acted(frame.last_crossing + 1, "step on the last crossing");
    if (env.step_boundaries != boundaries + 1) begin
      test_errors++;
      $error("the step on the last crossing did not act at the boundary");
    end
    wait_nibbles(2);
    scan_end(2);
  endtask

  // The readout of the nibble before completes, and the step acts at the start of orbit 1
  task automatic scan_step_restart_orbit();
    /*verilator no_inline_task*/
    ulm_frame frame;
    scan_begin(80, 6, $urandom_range(0, 16));
    wait_nibbles(1);
    step_in_orbit(0, 39, 16'h1234, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step in the restart orbit");
    step_in_orbit(0, env.dut_orbit_len - 1, 16'h1235, frame);
    check_step_acted(frame.last_crossing + 1, "step on the last crossing of the restart orbit");
    wait_nibbles(2);
    scan_end(3);
  endtask

  // Steps in four orbits in a row open a nibble at each orbit start, each step in the restart orbit of
  // the nibble the one before opened. The third opens the tag of the nibble read out before them, whose
  // record may not have started yet, so it can wait.
  task automatic scan_steps_back_to_back_k128();
    /*verilator no_inline_task*/
    ulm_frame frame;
    int unsigned waits;
    scan_begin(TB_NUM_SLOTS, 4, TB_MAX_K);
    env.sink.stall_permille = 300;
    wait_nibbles(1);
    waits = env.tag_waits;
    for (int i = 0; i < 4; i++) begin
      step_in_orbit(0, 41, 16'(16'h0400 + i), frame);
      while (env.steps_acted == 0 || env.step_act_crossing <= frame.last_crossing) @(posedge clk);
    end
    $display("orbit starts at which the steps waited for a held tag: %0d", env.tag_waits - waits);
    wait_nibbles(1);
    step_in_orbit(0, 41, 16'h0500, frame);
    wait_nibbles(1);
    step_in_orbit(0, 41, 16'h0501, frame);
    wait_nibbles(2);
    scan_end(4);
  endtask

  // A soft reset alone clears the step number; with a step it takes the step's
  task automatic scan_step_with_soft_reset();
    /*verilator no_inline_task*/
    ulm_frame frame;
    scan_begin(80, 4, $urandom_range(0, 16));
    wait_nibbles(1);
    step_in_orbit(3, 39, 16'h00A1, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step before the soft reset");
    wait_position(4, 10);
    random_fast(OPC_SOFT_RESET);
    wait_nibbles(1);
    wait_position(2, 10);
    check_scan_status("after a soft reset alone");
    step_in_orbit(3, 39, 16'h00A2, frame);
    env.commands.push(ulm_frame::fast(OPC_SOFT_RESET));
    check_step_acted(next_orbit_start(frame.last_crossing), "step with a soft reset");
    wait_position(2, 10);
    check_scan_status("after a step with a soft reset");
    wait_nibbles(2);
    scan_end(2);
  endtask

  // A step with the run stop sets the number only, a soft reset outside the run and a run start clear
  // it, and a step with a run start gives the first nibble its number
  task automatic scan_step_with_run_stop();
    /*verilator no_inline_task*/
    ulm_frame frame;
    longint acts;
    scan_begin(160, 4, $urandom_range(0, 16));
    wait_nibbles(1);
    step_in_orbit(4, 39, 16'h0C01, frame);
    env.push_write(REG_CONTROL, 32'h0);
    acts = next_orbit_start(frame.last_crossing);
    check_step_acted(acts, "step with the run stop");
    if (env.run) begin
      test_errors++;
      $error("the run did not stop with the step");
    end
    crossings(env.dut_orbit_len);
    check_scan_status("outside the run after the step");

    step_at(bunch_of_next_orbit(39), 16'h0C02, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step outside a run");
    crossings(env.dut_orbit_len / 2);
    check_scan_status("after a step outside a run");
    random_fast(OPC_SOFT_RESET);
    crossings(env.dut_orbit_len);
    check_scan_status("after a soft reset outside a run");
    step_at(bunch_of_next_orbit(39), 16'h0C04, frame);
    crossings(env.dut_orbit_len);
    start_run();
    wait_position(1, 10);
    check_scan_status("after a run start alone");
    wait_nibbles(1);
    stop_run();
    crossings(env.dut_orbit_len);

    step_at(bunch_of_next_orbit(39), 16'h0C03, frame);
    env.push_write(REG_CONTROL, 32'h1);
    check_step_acted(next_orbit_start(frame.last_crossing), "step with the run start");
    wait_position(1, 10);
    check_scan_status("after a step with the run start");
    wait_nibbles(2);
    scan_end(3);
  endtask

  // A step acting outside a run is counted with the steps ignored with scan mode off: before the first
  // run, with a soft reset, with the run stop and between runs. A step acting with the run start or in
  // the run is not. The orbit holds a step and the CONTROL write before one orbit start.
  task automatic check_steps_ignored(int unsigned expected, string what);
    /*verilator no_inline_task*/
    if (env.steps_ignored != expected) begin
      test_errors++;
      $error("%s: the model counts %0d ignored steps, expected %0d", what, env.steps_ignored, expected);
    end
    check_counter(RFC_STEP_IGNORED, expected, what);
  endtask

  task automatic scan_step_before_run_counted();
    /*verilator no_inline_task*/
    ulm_frame frame;
    scan_settings(160, 4, $urandom_range(0, 16));
    $display("%s", cfg.describe());
    hardware_reset();
    configure();

    // before the first run
    step_at(bunch_of_next_orbit(39), 16'h2001, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step before the first run");
    check_scan_status("after a step before the first run");
    step_at(bunch_of_next_orbit(39), 16'h2002, frame);
    env.commands.push(ulm_frame::fast(OPC_SOFT_RESET));
    check_step_acted(next_orbit_start(frame.last_crossing), "step with a soft reset outside a run");
    check_scan_status("after a step with a soft reset outside a run");
    check_steps_ignored(2, "steps before the first run");

    // with scan mode off
    env.push_nibble_size(8, 0);
    wait_commands();
    step_at(bunch_of_next_orbit(39), 16'h2003, frame);
    crossings(env.dut_orbit_len);
    check_scan_status("after a step with scan mode off");
    env.push_nibble_size(4, 1);
    wait_commands();
    check_steps_ignored(3, "steps before the first run and with scan mode off");

    // with the run start, then in the run
    step_at(bunch_of_next_orbit(39), 16'h2004, frame);
    env.push_write(REG_CONTROL, 32'h1);
    check_step_acted(next_orbit_start(frame.last_crossing), "step with the run start");
    wait_position(1, 10);
    check_scan_status("after a step with the run start");
    wait_nibbles(1);
    step_in_orbit(3, 39, 16'h2005, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step in the run");
    wait_nibbles(1);
    check_steps_ignored(3, "steps with the run start and in the run");

    // with the run stop, then between runs
    step_in_orbit(5, 39, 16'h2006, frame);
    env.push_write(REG_CONTROL, 32'h0);
    check_step_acted(next_orbit_start(frame.last_crossing), "step with the run stop");
    if (env.run) begin
      test_errors++;
      $error("the run did not stop with the step");
    end
    crossings(env.dut_orbit_len);
    check_scan_status("after a step with the run stop");
    step_at(bunch_of_next_orbit(39), 16'h2007, frame);
    check_step_acted(next_orbit_start(frame.last_crossing), "step between runs");
    check_scan_status("after a step between runs");
    check_steps_ignored(5, "steps with the run stop and between runs");

    // a run start alone clears the number
    start_run();
    wait_position(1, 10);
    check_scan_status("after a run start alone");
    wait_nibbles(1);
    scan_end(3);
    check_steps_ignored(5, "steps at the end");
  endtask

  // REGISTERS
  // NIBBLE_SIZE below 8 needs scan mode first, and scan mode can be cleared only once n is 8 or more
  task automatic scan_mode_nibble_size_order();
    /*verilator no_inline_task*/
    int unsigned refused;
    short_orbit(80);
    cfg.bc_offset = SCAN_BC_OFFSET;
    hardware_reset();
    configure();
    refused = env.writes_refused;
    write_reg(REG_NIBBLE_SIZE, 32'h4);
    check_reg(REG_NIBBLE_SIZE, 32'h8, "n = 4 without scan mode refused");
    write_reg(REG_SCAN_CONTROL, 32'h1);
    write_reg(REG_NIBBLE_SIZE, 32'h4);
    check_reg(REG_NIBBLE_SIZE, 32'h4, "n = 4 in scan mode");
    write_reg(REG_NIBBLE_SIZE, 32'h3);
    write_reg(REG_NIBBLE_SIZE, 32'hD);
    check_reg(REG_NIBBLE_SIZE, 32'h4, "n = 3 and 13 refused in scan mode");
    write_reg(REG_SCAN_CONTROL, 32'h0);
    check_reg(REG_SCAN_CONTROL, 32'h1, "scan mode kept with n = 4");
    check_counter(RFC_WRITE_REFUSED, refused + 4, "refusals so far");

    // A run in scan mode at n = 4, then the mode cleared in the allowed order
    cfg.scan_mode = 1;
    cfg.nibble_size = 4;
    start_run();
    write_reg(REG_SCAN_CONTROL, 32'h0);
    wait_nibbles(2);
    stop_run();
    drain();
    write_reg(REG_NIBBLE_SIZE, 32'h7);
    write_reg(REG_NIBBLE_SIZE, 32'h8);
    write_reg(REG_SCAN_CONTROL, 32'h0);
    check_reg(REG_SCAN_CONTROL, 32'h0, "scan mode cleared with n = 8");
    write_reg(REG_NIBBLE_SIZE, 32'h7);
    check_reg(REG_NIBBLE_SIZE, 32'h8, "n = 7 refused after scan mode was cleared");
    cfg.scan_mode = 0;
    cfg.nibble_size = 8;
    start_run();
    wait_nibbles(1);
    scan_end(3);
  endtask

  // With scan mode off a step is counted and changes nothing else
  task automatic scan_step_scan_off();
    /*verilator no_inline_task*/
    ulm_frame frame;
    short_orbit(80);
    cfg.bc_offset = SCAN_BC_OFFSET;
    hardware_reset();
    configure();
    step_at(bunch_of_next_orbit(39), 16'h7777, frame);
    start_run();
    wait_nibbles(1);
    step_in_orbit(5, 39, 16'h7778, frame);
    step_in_orbit(orbits_per_nibble() - 1, env.dut_orbit_len - 1, 16'h7779, frame);
    wait_nibbles(2);
    if (env.steps_acted != 0 || env.steps_ignored != 3) begin
      test_errors++;
      $error("%0d steps acted and %0d were ignored with scan mode off, expected 0 and 3", env.steps_acted,
             env.steps_ignored);
    end
    scan_end(2);
  endtask

  // COMMAND BIT FLIPS
  // One bit of a step frame flipped per nibble, right after the BCR so that the guard ends well
  // before the next one. The flushed frame marks the struck nibble and every nibble opened until an
  // accepted step, which is sent one nibble later.
  task automatic scan_step_bit_sweep();
    /*verilator no_inline_task*/
    ulm_frame frame;
    bit [31:0] value;
    scan_begin(80, 4, $urandom_range(0, 16));
    for (int flipped = 0; flipped < STEP_LENGTH; flipped++) begin
      bit [STEP_W-1:0] number = 16'($urandom);
      wait_nibbles(1);
      step_in_orbit(2, 39, number, frame, flipped);
      crossings(IDLE_GUARD + 4);
      if (!env.step_uncertain) begin
        test_errors++;
        $error("bit %0d flipped: the model did not flush the frame", flipped);
      end
      wait_nibbles(1);
      step_in_orbit(2, 39, number + 16'h1, frame);
      env.coverage.sample_fault_at(FK_COMMAND, FP_MIDDLE);
    end
    wait_nibbles(2);
    scan_end(2 * STEP_LENGTH);
    read_reg(REG_RF_COUNTER + RFC_CMD_GUARD, value);
    if (value != env.decoder.guard_hits) begin
      test_errors++;
      $error("RFC_CMD_GUARD %0d, the model counts %0d", value, env.decoder.guard_hits);
    end
    if (env.decoder.opcode_errors + env.decoder.parity_errors != scan_flips_sent) begin
      test_errors++;
      $error("%0d flushes for %0d flipped frames", env.decoder.opcode_errors + env.decoder.parity_errors,
             scan_flips_sent);
    end
  endtask

  // A flush outside a run sets the flag without an event, so the first nibbles of the run carry the
  // uncertain bit. Clearing scan mode clears the flag.
  task automatic scan_flip_outside_run();
    /*verilator no_inline_task*/
    ulm_frame frame;
    scan_settings(80, 4, $urandom_range(0, 16));
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    check_scan_status("after the configuration");
    step_at(bunch_of_next_orbit(39), 16'h3001, frame, 9);
    crossings(IDLE_GUARD + 4);
    check_scan_status("after a flush outside a run");
    start_run();
    wait_nibbles(2);
    step_in_orbit(2, 39, 16'h3002, frame);
    wait_nibbles(1);
    stop_run();
    drain();

    step_at(bunch_of_next_orbit(39), 16'h3003, frame, 20);
    crossings(IDLE_GUARD + 4);
    env.push_nibble_size(8, 0);
    wait_commands();
    env.push_nibble_size(4, 1);
    wait_commands();
    check_scan_status("after scan mode was cleared and set again");
    start_run();
    wait_nibbles(1);
    if (env.uncertain_events != 0) begin
      test_errors++;
      $error("the model raised %0d step-uncertain events outside a run", env.uncertain_events);
    end
    scan_end(4);
  endtask

  // A flipped last pad flushes the frame at its last bit. The first frame is flushed on the last
  // crossing of a nibble, which the ended nibble's map and the next nibble both show. The second is
  // flushed on the first crossing of a nibble, which only that nibble shows. The BCR sits in bunches
  // 40 to 47 so that both guards end before it.
  task automatic scan_flush_at_boundary();
    /*verilator no_inline_task*/
    ulm_frame frame;
    longint boundary;
    scan_settings(80, 4, $urandom_range(0, 16));
    cfg.bc_offset = 48;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    step_in_orbit(orbits_per_nibble() - 1, env.dut_orbit_len - 1, 16'h5001, frame, STEP_LENGTH - 1);
    wait_nibbles(2);
    step_in_orbit(2, 39, 16'h5002, frame);
    wait_nibbles(1);
    boundary = env.current.first_crossing + (longint'(env.dut_orbit_len) << env.dut_nibble_size);
    step_at(boundary, 16'h5003, frame, STEP_LENGTH - 1);
    wait_nibbles(1);
    step_in_orbit(2, 39, 16'h5004, frame);
    wait_nibbles(2);
    scan_end(5);
  endtask

  // At n = 4 a soft reset often acts while the afterglow unit still corrects the nibble before. Here it
  // acts at the start of orbit 2, while the correction of the nibble read out in orbit 0 runs.
  task automatic scan_soft_reset_during_correction();
    /*verilator no_inline_task*/
    scan_begin(TB_NUM_SLOTS, 4, TB_MAX_K);
    wait_nibbles(2);
    wait_position(1, 20);
    random_fast(OPC_SOFT_RESET);
    wait_nibbles(2);
    scan_end(3);
  endtask

  // SHORT NIBBLES WITH EVERY SECTION
  task automatic scan_steps_at_random(int unsigned steps);
    /*verilator no_inline_task*/
    ulm_frame frame;
    for (int i = 0; i < int'(steps); i++) begin
      int unsigned orbit_index;
      int unsigned last_bunch;
      wait_nibbles(1);
      orbit_index = $urandom_range(0, orbits_per_nibble() - 1);
      last_bunch = $urandom_range(39, env.dut_orbit_len - 1);
      step_in_orbit(orbit_index, last_bunch, 16'($urandom), frame);
    end
  endtask

  task automatic scan_n4_orbit80_all_sections();
    /*verilator no_inline_task*/
    scan_settings(80, 4, $urandom_range(0, TB_MAX_K));
    cfg.randomize_aux();
    cfg.sec_aux = 1;
    cfg.sec_bkg = 1;
    env.digitizer.rate_permille = 60;
    env.sink.stall_permille = 500;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    scan_steps_at_random(3);
    wait_nibbles(3);
    scan_end(4);
  endtask

  task automatic scan_n4_stall_90_full_orbit();
    /*verilator no_inline_task*/
    ulm_frame frame;
    scan_settings(TB_NUM_SLOTS, 4, TB_MAX_K);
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
    configure();
    start_run();
    wait_nibbles(1);
    step_in_orbit(2, 41, 16'h2001, frame);
    wait_nibbles(3);
    scan_end(3);
    if (env.nibbles_dropped != 0) begin
      test_errors++;
      $error("%0d nibbles dropped at n = 4 with the sink stalled 90%% of cycles", env.nibbles_dropped);
    end
  endtask

  // MU STATISTICS AT N = 16
  // The first-order bias of the zero-counting estimate is far off at N = 16, so the mean and variance
  // of -ln(N0 / N) are summed over the binomial distribution of N0, with N0 = 0 left out as the block
  // leaves a saturated group out.
  function automatic void zero_count_moments(real truth, int unsigned orbits, output real mean, output real variance);
    real p;
    real weight;
    real value;
    real weight_sum = 0.0;
    real first = 0.0;
    real second = 0.0;
    real choose = 1.0;
    p = $exp(-truth);
    for (int k = 0; k <= int'(orbits); k++) begin
      weight = choose * $pow(p, real'(k)) * $pow(1.0 - p, real'(int'(orbits) - k));
      if (k != 0) begin
        value = $ln(real'(orbits)) - $ln(real'(k));
        weight_sum += weight;
        first += weight * value;
        second += weight * value * value;
      end
      choose = choose * real'(int'(orbits) - k) / real'(k + 1);
    end
    mean = first / weight_sum;
    variance = second / weight_sum - mean * mean;
  endfunction

  task automatic scan_mu_statistics_n4();
    /*verilator no_inline_task*/
    int unsigned records = 40;
    real deviation_sum = 0.0;
    real variance_sum = 0.0;
    int unsigned samples = 0;
    real z;
    scan_settings(80, 4, 4);
    cfg.randomize_masks = 0;
    cfg.set_defaults();
    cfg.bc_offset = SCAN_BC_OFFSET;
    cfg.orbit_len = 80;
    cfg.nibble_size = 4;
    cfg.mu_milli = 1200;
    cfg.noise_rate = 0.05;
    cfg.build_fill();
    env.collect_raw = 1;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(records);
    stop_run();
    drain();
    foreach (env.stat_raw[i]) begin
      int unsigned bunch = i % cfg.orbit_len;
      real truth = cfg.true_mu(bunch);
      real mean;
      real variance;
      if (truth < 0.05) continue;
      zero_count_moments(truth, 1 << cfg.nibble_size, mean, variance);
      deviation_sum += real'(env.stat_raw[i]) / 4096.0 - mean;
      variance_sum += variance / TB_GROUPS;
      samples++;
    end
    z = variance_sum > 0.0 ? deviation_sum / $sqrt(variance_sum) : 99.0;
    $display("statistics at n = 4: %0d bunch samples, mean deviation %0.6f, sigma of the mean %0.6f, z = %0.2f",
             samples, deviation_sum / samples, $sqrt(variance_sum) / samples, z);
    if (samples < 100 || z > 4.0 || z < -4.0) begin
      test_errors++;
      $error("estimated mu is %0.2f standard deviations from the binomial expectation", z);
    end
    check_scan_counters();
  endtask

  task automatic run_scan_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "scan_step_ordinary_orbit": scan_step_ordinary_orbit();
      "scan_step_last_orbit": scan_step_last_orbit();
      "scan_step_last_crossing": scan_step_last_crossing();
      "scan_step_restart_orbit": scan_step_restart_orbit();
      "scan_steps_back_to_back_k128": scan_steps_back_to_back_k128();
      "scan_step_with_soft_reset": scan_step_with_soft_reset();
      "scan_step_with_run_stop": scan_step_with_run_stop();
      "scan_step_before_run_counted": scan_step_before_run_counted();
      "scan_mode_nibble_size_order": scan_mode_nibble_size_order();
      "scan_step_scan_off": scan_step_scan_off();
      "scan_step_bit_sweep": scan_step_bit_sweep();
      "scan_flip_outside_run": scan_flip_outside_run();
      "scan_flush_at_boundary": scan_flush_at_boundary();
      "scan_soft_reset_during_correction": scan_soft_reset_during_correction();
      "scan_n4_orbit80_all_sections": scan_n4_orbit80_all_sections();
      "scan_n4_stall_90_full_orbit": scan_n4_stall_90_full_orbit();
      "scan_mu_statistics_n4": scan_mu_statistics_n4();
      default: known = 0;
    endcase
  endtask
