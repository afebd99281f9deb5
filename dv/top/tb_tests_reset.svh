  // SHORT HARDWARE RESETS IN TRAFFIC

  typedef enum int {
    RESET_IN_STREAM,
    RESET_IN_READBACK,
    RESET_IN_WRITE,
    RESET_IN_COEF_CLEAR,
    RESET_IN_SELFTEST,
    RESET_IN_PROCESSING,
    RESET_AT_BOUNDARY
  } reset_moment_e;

  localparam int COEF_CLEAR_CYCLES = TB_NUM_SLOTS / 32 + 288;

  int unsigned sweep_resets;
  int unsigned phase_deck[$];  // every phase once before any repeats

  // Configured run up to one more record matched
  task automatic run_to_record(string what);
    /*verilator no_inline_task*/
    int unsigned start_count = env.scoreboard.matched;
    longint unsigned deadline;
    configure();
    start_run();
    deadline = cycles + 4 * nibble_cycles();
    while (env.scoreboard.matched == start_count && cycles < deadline) @(posedge clk);
    if (env.scoreboard.matched == start_count) begin
      test_errors++;
      $error("%s: no record matched the model within 4 nibbles of the run start", what);
    end else $display("%s: record of nibble %0d matched", what, env.scoreboard.last_number);
  endtask

  // Reset of `low_cycles` at a drawn phase, with a drawn frame in the first crossing after it
  task automatic sweep_reset(int unsigned low_cycles, string moment, output ulm_frame frame);
    /*verilator no_inline_task*/
    int unsigned phase;
    if (phase_deck.size() == 0) begin
      for (int p = 0; p < TB_CYCLES_PER_XING; p++) phase_deck.push_back(p);
      phase_deck.shuffle();
    end
    phase = phase_deck.pop_front();
    if ($urandom_range(0, 1)) frame = ulm_frame::write(cfg.chip_id, REG_GROUP_ENABLE, $urandom());
    else frame = ulm_frame::read(cfg.chip_id, REG_ID);
    frame.kind = FRAME_RAW;
    sweep_resets++;
    $display("reset %0d: %s, %s frame in the first crossing", sweep_resets, moment,
             frame.opcode == OPC_WRITE ? "write" : "read");
    short_reset(low_cycles, phase, frame);
  endtask

  // The decoder waits for its idle guard, so the frame is lost and only its rising bits are counted
  task automatic check_first_access(ulm_frame frame, string what);
    /*verilator no_inline_task*/
    wait_sent(frame, what);
    if (frame.start_crossing != 0) begin
      test_errors++;
      $error("%s: the frame started in crossing %0d, not in the first crossing after reset", what,
             frame.start_crossing);
    end
    crossings(RDBK_DELAY + RDBK_BITS + 2);
    check_reg(REG_GROUP_ENABLE, 32'hFFFF_FFFF, {what, ", GROUP_ENABLE"});
    check_counter(RFC_CMD_GUARD, env.decoder.guard_hits, {what, ", RFC_CMD_GUARD"});
  endtask

  task automatic reset_in(reset_moment_e moment, int unsigned low_cycles, output ulm_frame frame);
    /*verilator no_inline_task*/
    int unsigned offset;
    longint unsigned deadline = cycles + 4 * nibble_cycles();
    ulm_frame traffic;
    bit [31:0] status;
    case (moment)

      // Record on the stream with the sink mostly stalled
      RESET_IN_STREAM: begin
        env.sink.stall_permille = 850;
        while (!env.sink.on_stream() && cycles < deadline) @(posedge clk);
        if (!env.sink.on_stream()) begin
          test_errors++;
          $error("no record reached the stream within 4 nibbles");
        end
        offset = $urandom_range(0, 150);
        clocks(offset);
        sweep_reset(low_cycles, $sformatf("%0d cycles into a stalled record, %0d words taken", offset,
                                          env.sink.words.size()), frame);
        env.sink.stall_permille = 200;
      end

      // Read-back window open on the command line
      RESET_IN_READBACK: begin
        traffic = ulm_frame::read(cfg.chip_id, REG_ORBIT_LEN);
        env.commands.push(traffic);
        do @(negedge clk); while (rdbk_oe !== 1'b1 && cycles < deadline);
        if (rdbk_oe !== 1'b1) begin
          test_errors++;
          $error("the read-back of ORBIT_LEN did not start");
        end
        offset = $urandom_range(0, (RDBK_BITS - 1) * TB_CYCLES_PER_XING);
        clocks(offset);
        sweep_reset(low_cycles, $sformatf("%0d cycles into a read-back", offset), frame);
      end

      // Write frame on the command line, refused in a run if it ends
      RESET_IN_WRITE: begin
        traffic = ulm_frame::write(cfg.chip_id, REG_GROUP_ENABLE, 32'h0F0F_0F0F);
        env.commands.push(traffic);
        while (traffic.start_crossing < 0 && cycles < deadline) @(posedge clk);
        offset = $urandom_range(0, (traffic.bits.size() - 1) * TB_CYCLES_PER_XING);
        clocks(offset);
        sweep_reset(low_cycles, $sformatf("%0d cycles into a write frame of %0d bits", offset,
                                          traffic.bits.size()), frame);
      end

      // A first one-cycle reset in the run, then the reset under test during its coefficient clear
      RESET_IN_COEF_CLEAR: begin
        offset = $urandom_range(0, 2 * TB_CYCLES_PER_XING);
        clocks(offset);
        sweep_reset(1, "in the run, ahead of a reset in the coefficient clear", traffic);
        offset = $urandom_range(1, COEF_CLEAR_CYCLES - 2 * TB_CYCLES_PER_XING);
        clocks(offset);
        sweep_reset(low_cycles, $sformatf("%0d cycles into the coefficient clear", offset + 1), frame);
      end

      RESET_IN_SELFTEST: begin
        stop_run();
        drain();
        write_reg(REG_SELFTEST, 32'h1);
        if (!env.selftest_running) begin
          test_errors++;
          $error("the self-test did not start");
        end
        offset = $urandom_range(0, 4000);
        clocks(offset);
        sweep_reset(low_cycles, $sformatf("%0d cycles after a self-test start", offset), frame);
      end

      // Readout, mu unit and afterglow passes of the nibble just ended
      RESET_IN_PROCESSING: begin
        wait_nibbles(1);
        offset = $urandom_range(0, 5500);
        clocks(offset);
        sweep_reset(low_cycles, $sformatf("%0d cycles after the end of nibble %0d", offset,
                                          env.last_finished.number), frame);
      end

      // Last crossing of a nibble or first of the next
      RESET_AT_BOUNDARY: begin
        wait_position((1 << env.dut_nibble_size) - 1, env.dut_orbit_len - 1);
        offset = $urandom_range(0, TB_CYCLES_PER_XING);
        clocks(offset);
        sweep_reset(low_cycles, $sformatf("%0d cycles after the start of the last crossing of nibble %0d",
                                          offset, env.nibble_number), frame);
      end
    endcase
  endtask

  task automatic hw_reset_one_cycle_sweep();
    /*verilator no_inline_task*/
    reset_moment_e moments[$] = '{RESET_IN_STREAM, RESET_IN_READBACK, RESET_IN_WRITE, RESET_IN_COEF_CLEAR,
                                  RESET_IN_SELFTEST, RESET_IN_PROCESSING, RESET_AT_BOUNDARY,
                                  RESET_IN_STREAM, RESET_AT_BOUNDARY, RESET_IN_PROCESSING, RESET_IN_READBACK};
    int unsigned lengths[$] = '{1, 1, 1, 1, 1, 1, 1, 2, 2, 1, 1};
    int unsigned order[$];
    ulm_frame frame;
    short_orbit(80);
    env.sink.stall_permille = 200;
    $display("%s", cfg.describe());
    hardware_reset();
    foreach (moments[i]) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      string what = $sformatf("after reset %0d", sweep_resets);
      if (i != 0) check_first_access(frame, what);
      run_to_record(what);
      reset_in(moments[order[i]], lengths[order[i]], frame);
    end
    check_first_access(frame, $sformatf("after reset %0d", sweep_resets));
    run_to_record($sformatf("after reset %0d", sweep_resets));
    stop_run();
    drain();
    check_matched(order.size() + 1);
  endtask

  task automatic run_reset_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "hw_reset_one_cycle_sweep": hw_reset_one_cycle_sweep();
      default: known = 0;
    endcase
  endtask
