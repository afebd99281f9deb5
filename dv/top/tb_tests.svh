  // TESTS

  task automatic short_orbit(int unsigned length);
    /*verilator no_inline_task*/
    if (!cfg.randomize() with {
      orbit_len == length;
      nibble_size == 8;
      afterglow_k <= 16;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
  endtask

  task automatic records_exact(int unsigned length, int unsigned records);
    /*verilator no_inline_task*/
    short_orbit(length);
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(records);
  endtask

  // Full orbit with an abort gap and the last slot filled
  task automatic records_exact_full_orbit();
    /*verilator no_inline_task*/
    int unsigned slots = TB_NUM_SLOTS;
    if (!cfg.randomize() with {
      orbit_len == slots;
      nibble_size == 8;
      afterglow_k == 128;
      stray_strikes == 2;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    cfg.abort_gap = 96;
    cfg.build_fill();
    cfg.fill[cfg.orbit_len-1] = 1;
    env.sink.stall_permille = 300;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(1);
  endtask

  task automatic counting_exact_full_rate();
    /*verilator no_inline_task*/
    short_orbit(80);
    env.digitizer.rate_permille = 110;
    env.sink.stall_permille = 880;
    env.sink.long_stall_permille = 1;
    env.sink.long_stall_cycles = 4000;
    hardware_reset();
    run_records(3);
    $display("full rate: %0d readouts, %0d words checked, %0d mismatches, %0.1f MHz per channel, sink ready %0.1f%% of cycles",
             env.readout.readouts, env.readout.words_checked, env.readout.mismatches,
             40.0 * real'(env.digitizer.channel_hits) / real'(env.digitizer.channel_samples),
             100.0 * real'(env.sink.ready_cycles) / real'(env.sink.cycles));
    if (env.readout.readouts < 3) begin
      test_errors++;
      $error("only %0d readouts checked", env.readout.readouts);
    end
  endtask

  task automatic latency_k128();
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
    env.sink.stall_permille = 0;
    hardware_reset();
    run_records(1);
    latency = env.sink.last_word_cycle - env.nibble_end_cycle[0];
    $display("latency from the end of nibble 0 to its CRC word: %0d cycles (limit 400000)", latency);
    if (env.nibble_end_cycle[0] < 0 || env.scoreboard.received == 0 || latency > 400000) begin
      test_errors++;
      $error("latency %0d cycles is above 400000 or was not measured", latency);
    end
  endtask

  // Zero counting: var(mu_hat) = (e^mu - 1) / (N G) for G averaged groups, bias (e^mu - 1) / (2N)
  task automatic mu_statistics();
    /*verilator no_inline_task*/
    int unsigned records = 6;
    real deviation_sum = 0.0;
    real variance_sum = 0.0;
    int unsigned samples = 0;
    real z;
    short_orbit(80);
    cfg.randomize_masks = 0;
    cfg.set_defaults();
    cfg.orbit_len = 80;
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
      real n = real'(1 << cfg.nibble_size);
      real spread = ($exp(truth) - 1.0) / (n * TB_GROUPS);
      real bias = ($exp(truth) - 1.0) / (2.0 * n);
      if (truth < 0.05) continue;
      deviation_sum += real'(env.stat_raw[i]) / 4096.0 - truth - bias;
      variance_sum += spread;
      samples++;
    end
    z = variance_sum > 0.0 ? deviation_sum / $sqrt(variance_sum) : 99.0;
    $display("statistics: %0d bunch samples, mean deviation %0.6f, sigma of the mean %0.6f, z = %0.2f",
             samples, deviation_sum / samples, $sqrt(variance_sum) / samples, z);
    if (samples < 100 || z > 4.0 || z < -4.0) begin
      test_errors++;
      $error("estimated mu is %0.2f standard deviations from the true value", z);
    end
  endtask

  task automatic bcr_early_in_restart_orbit();
    /*verilator no_inline_task*/
    short_orbit(80);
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

  task automatic hist_double_error_at_restart();
    /*verilator no_inline_task*/
    int unsigned bunch = 10;
    int unsigned port = 5;
    short_orbit(80);
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position((1 << cfg.nibble_size) - 1, bunch + 20);
    hist_flip(bunch, port, 3);
    hist_flip(bunch, port, 40);
    env.current.uncorrectable(bunch, port);
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
  endtask

  task automatic filled_last_slot();
    /*verilator no_inline_task*/
    short_orbit(TB_NUM_SLOTS);
    cfg.abort_gap = 40;
    cfg.build_fill();
    cfg.fill[cfg.orbit_len-1] = 1;
    hardware_reset();
    run_records(2);
  endtask

  task automatic port_error_last_crossing();
    /*verilator no_inline_task*/
    int unsigned port = 2;
    short_orbit(80);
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

  task automatic port_tag_error();
    /*verilator no_inline_task*/
    int unsigned port = 6;
    short_orbit(80);
    hardware_reset();
    configure();
    start_run();
    wait_position(3, 0);
    env.digitizer.tag_fault_at[port] = env.crossing + 70;
    env.coverage.sample_fault(0, 2);
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(2);
  endtask

  task automatic backpressure_drop();
    /*verilator no_inline_task*/
    short_orbit(80);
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

  task automatic hw_reset_in_traffic();
    /*verilator no_inline_task*/
    ulm_frame frame;
    short_orbit(80);
    frame = ulm_frame::write(cfg.chip_id, REG_GROUP_ENABLE, 32'h1234_5678);
    env.sink.stall_permille = 200;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, 33);

    // The write lands in the first crossing after reset, where the decoder still waits for idle
    frame.kind = FRAME_RAW;
    hardware_reset(7, frame);
    wait_sent(frame, "write in the first crossing after reset");
    crossings(12);
    check_reg(REG_GROUP_ENABLE, 32'hFFFF_FFFF, "write in the first crossing after reset ignored");
    run_records(2);
  endtask

  // A nibble start in the middle of a nibble abandons it without a record at the next orbit start
  task automatic nibble_start_in_traffic();
    /*verilator no_inline_task*/
    ulm_frame start_frame = ulm_frame::fast(OPC_NIBBLE_START);
    int unsigned number;
    longint deadline;
    short_orbit(80);
    env.sink.stall_permille = 200;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, 0);
    number = env.nibble_number;
    env.commands.push(start_frame);
    wait_sent(start_frame, "nibble start");
    deadline = env.crossing + 2 * cfg.orbit_len;
    while (env.nibble_number == number && env.crossing < deadline) @(posedge clk);
    if (env.nibble_number == number || env.orbit_in_nibble != 0) begin
      test_errors++;
      $error("the nibble start did not open a new nibble at the next orbit start (nibble %0d, orbit %0d)",
             env.nibble_number, env.orbit_in_nibble);
    end
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(2);
  endtask

  task automatic soft_reset_in_traffic();
    /*verilator no_inline_task*/
    ulm_frame reset_frame = ulm_frame::fast(OPC_SOFT_RESET);
    ulm_frame probe;
    short_orbit(80);
    cfg.bc_offset = 0;
    probe = ulm_frame::read(cfg.chip_id, REG_ID);
    env.sink.stall_permille = 200;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, 0);
    env.commands.push(reset_frame);
    wait_sent(reset_frame, "soft reset");
    probe.not_before = env.crossing + cfg.orbit_len - env.bunch;
    env.commands.push(probe);
    wait_sent(probe, "read after the soft reset");
    if (probe.start_crossing != env.current.first_crossing) begin
      test_errors++;
      $error("probe read started in crossing %0d, soft reset acted in %0d", probe.start_crossing,
             env.current.first_crossing);
    end
    wait_readback(probe, "read after the soft reset");
    if (probe.readback != ID_VALUE) begin
      test_errors++;
      $error("ID read after the soft reset returned %08h", probe.readback);
    end
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(2);
  endtask

  // DR-1: stop during correction, then self-test and a fill write in the first crossing after it
  task automatic stop_then_selftest_refused();
    /*verilator no_inline_task*/
    ulm_frame stop;
    ulm_frame selftest;
    ulm_frame fill_write;
    short_orbit(80);
    cfg.bc_offset = 0;
    cfg.afterglow_k = 128;
    for (int k = 1; k <= 128; k++) cfg.h[k] = 16'($urandom_range(0, 600));
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);

    // The stop waits for the restart orbit to end, so the readout nibble is still corrected then
    stop = ulm_frame::write(cfg.chip_id, REG_CONTROL, 32'h0);
    env.commands.push(stop);
    wait_sent(stop, "run stop");
    selftest = ulm_frame::write(cfg.chip_id, REG_SELFTEST, 32'h1);
    fill_write = ulm_frame::write(cfg.chip_id, REG_COEF_FILL, 32'hFFFF_0000);
    selftest.not_before = env.crossing + cfg.orbit_len - env.bunch;
    env.commands.push(selftest);
    env.commands.push(fill_write);
    while (env.run) @(posedge clk);
    if (selftest.start_crossing != env.crossing) begin
      test_errors++;
      $error("self-test write started in crossing %0d, the stop acted in %0d", selftest.start_crossing,
             env.crossing);
    end
    wait_commands();
    drain();
    check_matched(1);
    check_counter(RFC_SELFTEST_REFUSED, 1, "self-test refused");
    check_counter(RFC_WRITE_REFUSED, 1, "fill write refused");
  endtask

  // DR-4: one copy of an h word and of a gain word upset in mid-run
  task automatic coefficient_copy_upset();
    /*verilator no_inline_task*/
    bit [31:0] value;
    short_orbit(80);
    env.map_care_default[7] = 32'hFF00_FFFF;
    hardware_reset();
    configure();
    start_run();
    wait_position(MID_ORBIT, 10);
    coef_flip(1, 0, 5);
    coef_flip(2, 64, 17);
    wait_nibbles(3);
    stop_run();
    drain();
    check_matched(3);
    read_reg(REG_RF_COUNTER + RFC_COEF_VOTE, value);
    $display("coefficient vote counter %0d", value);
    if (value == 0) begin
      test_errors++;
      $error("coefficient copy upsets were not counted");
    end
  endtask

  // DR-5: stray mask in its readmission streak, then a double-bit error and a port error
  task automatic stray_readmission_with_faults();
    /*verilator no_inline_task*/
    int unsigned group = 13;
    int unsigned port = group / 4;
    int unsigned filled = 40;
    short_orbit(80);
    cfg.stray_strikes = 2;
    cfg.stray_min_clean = 8;
    cfg.stray_frac = 8'd20;
    cfg.group_enable = '1;
    for (int g = 0; g < TB_GROUPS; g++) cfg.group_mask[g] = 16'hF << (4 * (g % 4));
    for (int p = 0; p < TB_PORTS; p++) cfg.chan_mask[p] = 16'hFFFF;
    for (int g = 0; g < TB_GROUPS; g++) cfg.gain[g] = 16'h4000;
    cfg.abort_gap = 0;
    cfg.build_fill();
    // one filled bunch, whose word is struck after its last update of the nibble
    for (int b = 0; b < int'(cfg.orbit_len); b++) cfg.fill[b] = (b == filled);
    cfg.glow_amplitude = 0.0;
    cfg.mu_milli = 2000;
    env.digitizer.group_scale[group] = 0.3;
    hardware_reset();
    configure();
    start_run();

    // Two nibbles out of band mask the group, the third brings it back in band
    wait_nibbles(2);
    env.digitizer.group_scale[group] = 1.0;
    wait_nibbles(1);
    $display("stray mask after the masking nibbles: %08h", env.model.stray_mask);

    // In band once, then the faults while the streak is at one
    wait_nibbles(1);
    wait_position(10, 0);
    env.digitizer.parity_fault_at[(port + 2) % TB_PORTS] = env.crossing + 20;
    wait_position((1 << cfg.nibble_size) - 1, filled + 20);
    hist_flip(filled, port, 7);
    hist_flip(filled, port, 90);
    env.current.uncorrectable(filled, port);
    wait_nibbles(3);
    stop_run();
    drain();
    check_matched(6);
  endtask

  // DR-6
  task automatic short_orbit_run_refused();
    /*verilator no_inline_task*/
    bit [31:0] value;
    short_orbit(80);
    hardware_reset();
    configure();
    write_reg(REG_ORBIT_LEN, TB_MIN_ORBIT - 1);
    crossings(2 * TB_MIN_ORBIT);
    write_reg(REG_CONTROL, 32'h1);
    crossings(3 * TB_MIN_ORBIT);
    check_reg(REG_CONTROL, 32'h0, "run enable at L = 79");
    check_counter(RFC_RUN_REFUSED, 1, "refused run enable");
    read_reg(REG_STATUS, value);
    if (value[ST_RUN]) begin
      test_errors++;
      $error("run active with L = 79");
    end
    write_reg(REG_ORBIT_LEN, cfg.orbit_len);
    crossings(3 * cfg.orbit_len);
    start_run();
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(1);
  endtask

  // DR-7
  task automatic back_to_back_reads();
    /*verilator no_inline_task*/
    ulm_frame first;
    ulm_frame second;
    short_orbit(80);
    hardware_reset();
    configure();
    first = ulm_frame::read(cfg.chip_id, REG_ID);
    second = ulm_frame::read(cfg.chip_id, REG_ORBIT_LEN);
    first.follower = second;
    env.commands.push(first);
    wait_commands();
    crossings(60);
    if (!first.readback_done || first.readback != ID_VALUE || !second.refused) begin
      test_errors++;
      $error("same chip: first read %08h done %b, second refused %b", first.readback, first.readback_done,
             second.refused);
    end
    first = ulm_frame::read(cfg.chip_id ^ 5'h1F, REG_ID);
    second = ulm_frame::read(cfg.chip_id, REG_ID);
    first.follower = second;
    env.commands.push(first);
    wait_commands();
    crossings(60);
    if (!second.refused || second.readback_done) begin
      test_errors++;
      $error("other chip first: second read refused %b", second.refused);
    end
    check_counter(RFC_READ_BUSY, 2, "reads refused for a busy line");
    check_reg(REG_ORBIT_LEN, cfg.orbit_len, "read after the refused ones");
  endtask

  // DR-8
  task automatic strobe_shift(int unsigned cycles_late);
    /*verilator no_inline_task*/
    short_orbit(80);
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, 30);
    env.current.nib_bad = 1;
    env.current.counts_unknown = 1;
    env.current.strobe_flag = 1;
    foreach (env.current.map_care[i]) env.current.map_care[i] = '0;
    if (cycles_late < 6) env.stretch_next = cycles_late;
    else env.shorten_left = 12 - cycles_late;
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
  endtask

  // DR-9
  task automatic bcr_misplaced_at_boundaries();
    /*verilator no_inline_task*/
    int unsigned last_orbit;
    short_orbit(80);
    hardware_reset();
    configure();
    start_run();
    last_orbit = (1 << cfg.nibble_size) - 1;
    wait_nibbles(1);
    wait_position(last_orbit, 2);
    env.commands.bcr_shift = 1;
    env.current.bcr_flags[2] = 1;
    env.current.bcr_count++;
    env.coverage.sample_fault(2, 0);
    wait_nibbles(1);
    wait_position(last_orbit, 2);
    env.commands.bcr_shift = -1;
    env.current.bcr_flags[3] = 1;
    env.current.bcr_count++;
    env.coverage.sample_fault(1, 0);
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(4);
  endtask

  // DR-2 and DR-10: abort gap and K above L
  task automatic abort_gap_k_above_orbit();
    /*verilator no_inline_task*/
    short_orbit(80);
    cfg.afterglow_k = 128;
    for (int k = 1; k <= 128; k++) cfg.h[k] = 16'($urandom_range(0, 1500) >> (k > 4 ? 3 : 0));
    cfg.abort_gap = 12;
    cfg.build_fill();
    hardware_reset();
    run_records(2);
  endtask

  // Every configuration register and a spread of coefficient words, written back to back and read back
  task automatic config_registers_read_back();
    /*verilator no_inline_task*/
    bit [9:0] address[$];
    bit [31:0] written[$];
    bit [31:0] mask[$];
    hardware_reset();
    crossings(IDLE_GUARD + 2);
    address = '{REG_BC_OFFSET, REG_NIBBLE_SIZE, REG_AFTERGLOW_K, REG_STRAY, REG_GROUP_ENABLE, REG_PORT_DELAY,
                REG_PORT_DELAY + 1, REG_LE_WINDOW, REG_LE_WINDOW + 1, REG_CHAN_MASK, REG_CHAN_MASK + 3,
                REG_GROUP_MASK, REG_GROUP_MASK + 15, REG_COEF_H, REG_COEF_H + 63, REG_COEF_GAIN,
                REG_COEF_GAIN + 15, REG_COEF_FILL, REG_COEF_FILL + TB_NUM_SLOTS / 32 - 1, REG_ORBIT_LEN};
    mask = '{32'hFFF, 32'hF, 32'hFF, 32'h003F_0FFF, '1, 32'h3F3F_3F3F, 32'h3F3F_3F3F, 32'h3F3F_3F3F,
             32'h3F3F_3F3F, '1, '1, '1, '1, '1, '1, '1, '1, '1, '1, 32'h1FFF};
    foreach (address[i]) begin
      bit [31:0] value = $urandom & mask[i];
      if (address[i] == REG_NIBBLE_SIZE) value = $urandom_range(8, 12);
      if (address[i] == REG_AFTERGLOW_K) value = $urandom_range(0, 128);
      if (address[i] == REG_ORBIT_LEN) value = $urandom_range(TB_MIN_ORBIT, TB_NUM_SLOTS);
      written.push_back(value);
      env.commands.push(ulm_frame::write(cfg.chip_id, address[i], value));
    end
    wait_commands();
    foreach (address[i]) check_reg(address[i], written[i], $sformatf("register %03h", address[i]));
    check_reg(REG_ID, ID_VALUE, "identifier");
    check_counter(RFC_WRITE_REFUSED, 0, "no write refused");
  endtask

  // Commands right after a reset from time zero, and a write that ends on an orbit start
  task automatic command_guard_after_reset();
    /*verilator no_inline_task*/
    ulm_frame first;
    ulm_frame aligned;
    first = ulm_frame::write(cfg.chip_id, REG_GROUP_ENABLE, 32'h1234_5678);
    first.kind = FRAME_RAW;
    hardware_reset(30, first);
    wait_sent(first, "write in the first crossing after reset");
    crossings(IDLE_GUARD + 2);
    check_reg(REG_GROUP_ENABLE, 32'hFFFF_FFFF, "write in the first crossing after reset ignored");
    aligned = ulm_frame::write(cfg.chip_id, REG_STRAY, 32'h0021_068F);
    aligned.free_position = 1;
    aligned.not_before = env.crossing + (2 * TB_NUM_SLOTS - env.bunch - aligned.length() + 1) % TB_NUM_SLOTS;
    env.commands.push(aligned);
    wait_sent(aligned, "write ending on an orbit start", 2 * TB_NUM_SLOTS);
    crossings(4);

    // The orbit length is still its reset value, so the bunch is the crossing modulo NUM_SLOTS
    if (aligned.last_crossing % TB_NUM_SLOTS != 0) begin
      test_errors++;
      $error("the write ended in bunch %0d, not on an orbit start", aligned.last_crossing % TB_NUM_SLOTS);
    end
    check_reg(REG_STRAY, 32'h0021_068F, "write ending on an orbit start");
    check_counter(RFC_WRITE_REFUSED, 0, "no write refused");
  endtask

  task automatic next_free_phase();
    /*verilator no_inline_task*/
    do @(negedge clk); while (env.phase != TB_CYCLES_PER_XING - 1);
  endtask

  // Every word in flight must be found in the line as {hits, tag, parity} from bit 0
  task automatic check_line_layout(int unsigned port, longint first, longint last);
    /*verilator no_inline_task*/
    bit [LINE_MACRO_W-1:0] stored[LINE_WORDS];
    for (int address = 0; address < LINE_WORDS; address++) stored[address] = line_peek(port, address);
    for (longint target = first; target <= last; target++) begin
      bit [TB_HIT_W+TB_TAG_W:0] expected = env.digitizer.stored_word(port, target);
      int found = -1;
      for (int address = 0; address < LINE_WORDS; address++) begin
        if (stored[address] === LINE_MACRO_W'(expected)) found = address;
      end
      if (found < 0) begin
        test_errors++;
        $error("port %0d word for crossing %0d (tag %03h) not found in the line", port, target,
               expected[TB_TAG_W:1]);
        for (int address = 0; address < LINE_WORDS; address++) begin
          $display("line %0d address %2d: %h", port, address, stored[address]);
        end
      end else begin
        $display("port %0d word for crossing %0d (tag %03h, parity %0d) at address %0d", port, target,
                 expected[TB_TAG_W:1], expected[0], found);
      end
    end
  endtask

  // Every word of one delay line struck in the free phase, with `delay` words in flight
  task automatic delay_line_bit_flip();
    /*verilator no_inline_task*/
    int unsigned port = 3;
    int unsigned delay = 5;
    int unsigned bit_index = 1 + TB_TAG_W + 8 * 5 + 2;  // channel 5, bin 2
    longint struck;
    short_orbit(80);
    cfg.port_delay[port] = 6'(delay);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, 30);

    next_free_phase();
    struck = env.crossing;
    check_line_layout(port, struck + 1, struck + delay);
    line_flip_all(port, bit_index);
    env.digitizer.flip_stored(port, struck + 1, struck + delay, bit_index);
    env.coverage.sample_fault(0, 1);
    crossings(delay + 1);
    if (!env.current.port_errors[port] || env.current.port_tag_errors != 0) begin
      test_errors++;
      $error("model: parity errors %02h, tag errors %02h after the strike on port %0d",
             env.current.port_errors, env.current.port_tag_errors, port);
    end

    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    check_reg(REG_EM_COUNTER + EV_PORT_PARITY, delay, "parity events from the struck line");
    check_reg(REG_EM_COUNTER + EV_PORT_TAG, 0, "tag events");
  endtask

  task automatic delay_change_refused_in_run();
    /*verilator no_inline_task*/
    bit [31:0] delays = '0;
    bit [31:0] changed;
    short_orbit(80);
    $display("%s", cfg.describe());
    for (int k = 0; k < 4; k++) delays[8*k+:8] = {2'b0, cfg.port_delay[k]};
    changed = delays ^ 32'h2A15_0B31;
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position(MID_ORBIT, 10);

    write_reg(REG_PORT_DELAY, changed);
    if (env.writes_refused != 1) begin
      test_errors++;
      $error("model: %0d writes refused, expected 1", env.writes_refused);
    end
    check_reg(REG_PORT_DELAY, delays, "delays after the refused write");
    check_counter(RFC_WRITE_REFUSED, 1, "delay write refused in a run");

    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
    check_reg(REG_PORT_DELAY, delays, "delays after the run");
  endtask

  task automatic check_matched(int unsigned records);
    /*verilator no_inline_task*/
    if (env.scoreboard.matched < records) begin
      test_errors++;
      $error("%0d records matched the model, expected at least %0d", env.scoreboard.matched, records);
    end
  endtask

  task automatic run_test(string name);
    env_ready = 1;
    case (name)
      "model_selftest": test_errors += ulm_model_selftest::run();
      "records_exact_orbit80": records_exact(80, 3);
      "records_exact_orbit200": records_exact(200, 3);
      "records_exact_full_orbit": records_exact_full_orbit();
      "counting_exact_full_rate_stalled": counting_exact_full_rate();
      "latency_k128_full_orbit": latency_k128();
      "mu_statistics": mu_statistics();
      "bcr_early_in_restart_orbit": bcr_early_in_restart_orbit();
      "hist_double_error_at_restart": hist_double_error_at_restart();
      "filled_bunch_last_slot": filled_last_slot();
      "port_parity_error_last_crossing": port_error_last_crossing();
      "port_tag_error": port_tag_error();
      "backpressure_two_nibbles_dropped": backpressure_drop();
      "hw_reset_in_traffic": hw_reset_in_traffic();
      "soft_reset_in_traffic": soft_reset_in_traffic();
      "nibble_start_in_traffic": nibble_start_in_traffic();
      "stop_then_selftest_refused": stop_then_selftest_refused();
      "coefficient_copy_upset": coefficient_copy_upset();
      "stray_readmission_with_faults": stray_readmission_with_faults();
      "short_orbit_run_refused": short_orbit_run_refused();
      "back_to_back_reads": back_to_back_reads();
      "config_registers_read_back": config_registers_read_back();
      "command_guard_after_reset": command_guard_after_reset();
      "strobe_late_1": strobe_shift(1);
      "strobe_late_11": strobe_shift(11);
      "bcr_misplaced_at_boundaries": bcr_misplaced_at_boundaries();
      "abort_gap_k_above_orbit": abort_gap_k_above_orbit();
      "delay_line_bit_flip": delay_line_bit_flip();
      "delay_change_refused_in_run": delay_change_refused_in_run();
      "records_nibble_size_9": records_at_nibble_size(9, 2);
      "records_nibble_size_10": records_at_nibble_size(10, 1);
      "records_nibble_size_11": records_at_nibble_size(11, 1);
      "records_nibble_size_12": records_at_nibble_size(12, 1);
      "counting_exact_nibble_size_9": counting_at_nibble_size(9);
      "filled_bunch_last_slot_full_orbit": filled_last_slot_full_orbit();
      default: begin
        bit found;
        run_fault_test(name, found);
        if (!found) run_acc_exposure_test(name, found);
        if (!found) run_mu_exposure_test(name, found);
        if (!found) run_ag_exposure_test(name, found);
        if (!found) run_fmt_exposure_test(name, found);
        if (!found) run_em_exposure_test(name, found);
        if (!found) run_gap_test(name, found);
        if (!found) run_tag_test(name, found);
        if (!found) run_aux_test(name, found);
        if (!found) run_bkg_test(name, found);
        if (!found) run_tpl_test(name, found);
        if (!found) run_tpl_fault_test(name, found);
        if (!found) random_test(name, found);
        if (!found) upset_or_unknown(name);
      end
    endcase
  endtask
