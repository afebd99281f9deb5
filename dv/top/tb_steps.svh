  // COMMON STEPS

  // A normal orbit in the middle of a nibble at n = 4, neither the restart orbit nor the last one
  localparam int MID_ORBIT = 8;

  task automatic clocks(int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk);
  endtask

  task automatic crossings(int unsigned count);
    /*verilator no_inline_task*/
    longint target = env.crossing + count;
    while (env.crossing < target) @(posedge clk);
  endtask

  // Hold reset, then release it in the middle of a crossing
  task automatic hardware_reset(int unsigned low_cycles = 30, ulm_frame first_frame = null);
    /*verilator no_inline_task*/
    @(posedge clk);
    rst_n <= 1'b0;
    chip_id <= cfg.chip_id;
    env.hw_reset();
    clocks(low_cycles);
    while (env.phase != 3) @(posedge clk);
    rst_n <= 1'b1;
    env.hw_reset();
    if (first_frame != null) env.commands.push(first_frame);
    @(posedge clk);
  endtask

  function automatic void check_outputs_low(string when);
    if (m_axis_tvalid !== 1'b0 || m_axis_tlast !== 1'b0 || rdbk_oe !== 1'b0 || rdbk_out !== 1'b0) begin
      test_errors++;
      $error("%s: tvalid %b tlast %b rdbk_oe %b rdbk_out %b, expected all low", when, m_axis_tvalid,
             m_axis_tlast, rdbk_oe, rdbk_out);
    end
  endfunction

  // Short reset, its first low cycle in the given phase
  // rst_n changes at the falling edge so that the model takes the reset between the ticks of two rising
  // edges, whatever the order of the processes at an edge. The outputs are checked at the falling edge
  // of every cycle from the one after the first low cycle to the one after the first high cycle.
  task automatic short_reset(int unsigned low_cycles, int unsigned phase, ulm_frame first_frame = null);
    /*verilator no_inline_task*/
    longint first_low;
    do @(negedge clk); while (env.phase != phase);
    first_low = cycles;
    $display("cycle %0d: rst_n low for %0d cycles from phase %0d", first_low, low_cycles, phase);
    rst_n = 1'b0;
    chip_id = cfg.chip_id;
    env.hw_reset();
    repeat (low_cycles) begin
      @(negedge clk);
      check_outputs_low($sformatf("cycle %0d of a reset from cycle %0d", cycles - first_low, first_low));
    end
    rst_n = 1'b1;
    env.hw_reset();
    if (first_frame != null) env.commands.push(first_frame);
    @(negedge clk);
    check_outputs_low($sformatf("cycle after rst_n rose, reset from cycle %0d", first_low));
  endtask

  task automatic wait_sent(ulm_frame frame, string what, int unsigned limit = 1000);
    /*verilator no_inline_task*/
    longint start = env.crossing;
    while (!frame.sent && env.crossing < start + longint'(limit)) @(posedge clk);
    if (!frame.sent) begin
      test_errors++;
      $error("%s was not sent within %0d crossings (started in crossing %0d, %0d frames waiting)", what,
             limit, frame.start_crossing, env.commands.pending.size());
    end
  endtask

  task automatic wait_readback(ulm_frame frame, string what);
    /*verilator no_inline_task*/
    longint start = env.crossing;
    while (!frame.readback_done && env.crossing < start + 200) @(posedge clk);
    if (!frame.readback_done) begin
      test_errors++;
      $error("%s: no read-back (sent %b, refused %b, last bit in crossing %0d)", what, frame.sent,
             frame.refused, frame.last_crossing);
    end
  endtask

  task automatic wait_commands();
    /*verilator no_inline_task*/
    while (!env.commands.idle()) @(posedge clk);
    crossings(2);
  endtask

  task automatic write_reg(bit [9:0] addr, bit [31:0] data);
    /*verilator no_inline_task*/
    env.push_write(addr, data);
    wait_commands();
  endtask

  task automatic read_reg(bit [9:0] addr, output bit [31:0] value);
    /*verilator no_inline_task*/
    ulm_frame frame = ulm_frame::read(cfg.chip_id, addr);
    env.commands.push(frame);
    wait_sent(frame, "read");
    if (frame.refused) begin
      value = '0;
      return;
    end
    while (!frame.readback_done && env.crossing < frame.last_crossing + RDBK_DELAY + RDBK_BITS + 2) begin
      @(posedge clk);
    end
    if (!frame.readback_done) begin
      test_errors++;
      $error("no read-back for address %03h", addr);
    end
    value = frame.readback;
  endtask

  task automatic check_reg(bit [9:0] addr, bit [31:0] expected, string what);
    /*verilator no_inline_task*/
    bit [31:0] value;
    read_reg(addr, value);
    if (value != expected) begin
      test_errors++;
      $error("%s: register %03h reads %08h, expected %08h", what, addr, value, expected);
    end else $display("%s: register %03h = %08h", what, addr, value);
  endtask

  task automatic check_counter(int index, bit [31:0] expected, string what);
    /*verilator no_inline_task*/
    check_reg(REG_RF_COUNTER + 10'(index), expected, what);
  endtask

  // Configuration from reset, then BCRs every orbit and the ports refilled
  task automatic configure();
    /*verilator no_inline_task*/
    if (env.crossing < IDLE_GUARD + 2) crossings(IDLE_GUARD + 2);
    env.push_config();
    while (!env.commands.idle()) @(posedge clk);
    env.commands.bcr_enable = 1;
    crossings(3 * cfg.orbit_len + 70);
    check_reg(REG_ORBIT_LEN, cfg.orbit_len, "orbit length");
    check_reg(REG_NIBBLE_SIZE, cfg.nibble_size, "nibble size");
    check_reg(REG_AFTERGLOW_K, cfg.afterglow_k, "afterglow depth");
  endtask

  task automatic start_run();
    /*verilator no_inline_task*/
    env.push_write(REG_CONTROL, 32'h1);
    while (!env.run) @(posedge clk);
  endtask

  task automatic stop_run();
    /*verilator no_inline_task*/
    env.push_write(REG_CONTROL, 32'h0);
    while (env.run) @(posedge clk);
  endtask

  task automatic wait_nibbles(int unsigned count);
    /*verilator no_inline_task*/
    int unsigned target = env.nibbles_finished + count;
    while (env.nibbles_finished < target) @(posedge clk);
  endtask

  // Wait for the crossing with this bunch in orbit index `orbit_index` of the current nibble
  task automatic wait_position(int unsigned orbit_index, int unsigned bunch);
    /*verilator no_inline_task*/
    while (!(env.run && env.orbit_in_nibble == orbit_index && env.bunch == bunch)) @(posedge clk);
  endtask

  // Every record owed has arrived and the sink holds nothing
  task automatic drain(longint unsigned limit_cycles = 2_000_000);
    /*verilator no_inline_task*/
    longint unsigned start = cycles;
    forever begin
      int unsigned owed = 0;
      foreach (env.scoreboard.expected[number]) if (!env.scoreboard.expected[number].optional) owed++;
      if (owed == 0 && env.sink.words.size() == 0 && m_axis_tvalid !== 1'b1 && env.maybe_record < 0) break;
      if (cycles - start > limit_cycles) break;
      @(posedge clk);
    end
    void'(env.scoreboard.missing());
  endtask

  // Standard run: configure, run `records` + 1 nibbles, stop and drain
  task automatic run_records(int unsigned records);
    /*verilator no_inline_task*/
    configure();
    start_run();
    wait_nibbles(records);
    stop_run();
    drain();
    if (env.scoreboard.matched < records) begin
      test_errors++;
      $error("%0d records matched the model, expected at least %0d", env.scoreboard.matched, records);
    end
  endtask

  function automatic longint unsigned nibble_cycles();
    return longint'(cfg.orbit_len) * (1 << cfg.nibble_size) * TB_CYCLES_PER_XING;
  endfunction
