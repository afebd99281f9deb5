  // FORMATTER UPSET TESTS
  // One bit of a formatter register is flipped while it holds a value of the struck nibble's record.
  // A checked register must give a record whose CRC fails or that carries a flag, an outvoted copy an
  // exact record, and the next record must be exact.

  // REGISTERS STRUCK
`define TB_FMT tb_top.dut.u_formatter
`define TB_FMT_SENDER tb_top.dut.u_formatter.u_sender
`define TB_FMT_FIELDS tb_top.dut.u_formatter.u_fields
`define TB_FMT_GUARD tb_top.dut.u_formatter.u_guard

  typedef enum int {
    FMT_STRIKE_WORD,
    FMT_STRIKE_WORD_COPY,
    FMT_STRIKE_INTEGRAL_FETCH,
    FMT_STRIKE_HEADER_FETCH,
    FMT_STRIKE_SLOT_READ,
    FMT_STRIKE_DESCRIPTOR,
    FMT_STRIKE_WORD_FLAGS,
    FMT_STRIKE_BITMAP_WRITE,
    FMT_STRIKE_PROGRESS,
    FMT_STRIKE_SEND_IDLE,
    FMT_STRIKE_JOB,
    FMT_STRIKE_ACCESS,
    FMT_STRIKE_READ_RETURN,
    FMT_STRIKE_AG_READ_DATA,
    FMT_STRIKE_EVENT,
    FMT_STRIKE_SKIP_COUNT,
    FMT_STRIKE_SKIP_OPERAND,
    FMT_STRIKE_IDLE_FIFO,
    FMT_STRIKE_RECORD_STATE,
    FMT_STRIKE_AUX_HOLD_COPY,
    FMT_STRIKE_AUX_HOLD_VOTED,
    FMT_STRIKE_RECORD_FLAGS
  } fmt_strike_e;

  localparam int FMT_STRIKE_WAIT = 200_000;  // cycles to find the register holding a value
  localparam logic [3:0] FMT_SEC_HEADER = 4'b0011;
  localparam logic [3:0] FMT_SEC_BUNCH = 4'b0101;
  localparam logic [3:0] FMT_SEC_AUX = 4'b1111;
  // The voted auxiliary read flag is struck while word 3 of this bunch arrives, so words 4 to 7 still
  // use it. A copy is struck while word 7 arrives, the only word whose status it could change.
  localparam int FMT_AUX_STRIKE_BUNCH = 5;
  localparam int FMT_AUX_STRIKE_WORD = 3;
  localparam int FMT_AUX_COPY_WORD = 7;
  localparam int FMT_PROGRESS_W = 24;
  // Progress counter of slot s in the guard state: above was_fill, both bounds, fault, timeout and tag
  localparam int FMT_OWNER_AG = 1;
  // Slot RAM request copy: owner, address, write enable, enable from bit 0 up
  localparam int FMT_ACCESS_ADDR_LOW = 2;
  // Slot read copy: owner, pending owner, valid, pending from bit 0 up
  localparam int FMT_READ_VALID = 4;
  // Event state copy: index, source, tag, code, valid, then the sender's pending parity and pending flags
  localparam int FMT_EVENT_SENDER_PENDING = $bits(ulm_pkg::ulm_ev_e) + ulm_pkg::NTAG_W + 8 + ulm_pkg::BUNCH_W + 2;
  localparam int FMT_RAW_UNIT_BIT = 11;  // raw mu 1.0 in a slot word {corrected, raw}, Q4.11
  localparam int FMT_PROGRESS_LOW = ulm_pkg::NUM_REC_SLOTS + 2 * FMT_PROGRESS_W + 2 + ulm_pkg::NTAG_W;

  // Afterglow write in a slot's request register, or afterglow read returning from the slot
  function automatic bit fmt_ag_write(int unsigned s);
`ifndef ULM_TB_NO_FAULTS
    if (s == 0) return `TB_FMT.g_slot[0].u_ram.access.ce === 1'b1 && `TB_FMT.g_slot[0].u_ram.access.we === 1'b1 &&
        `TB_FMT.g_slot[0].u_ram.access.owner == FMT_OWNER_AG;
    return `TB_FMT.g_slot[1].u_ram.access.ce === 1'b1 && `TB_FMT.g_slot[1].u_ram.access.we === 1'b1 &&
        `TB_FMT.g_slot[1].u_ram.access.owner == FMT_OWNER_AG;
`else
    return 0;
`endif
  endfunction

  function automatic bit fmt_ag_return(int unsigned s);
`ifndef ULM_TB_NO_FAULTS
    if (s == 0) return `TB_FMT.g_slot[0].u_ram.read.valid === 1'b1 && `TB_FMT.g_slot[0].u_ram.read.owner == FMT_OWNER_AG;
    return `TB_FMT.g_slot[1].u_ram.read.valid === 1'b1 && `TB_FMT.g_slot[1].u_ram.read.owner == FMT_OWNER_AG;
`else
    return 0;
`endif
  endfunction

  event fmt_voted_force;
  event fmt_voted_release;
  logic fmt_voted_value;

  // Wait for the register to hold a live value, then flip one bit of it between two edges
  task automatic fmt_strike(fmt_strike_e target, int unsigned bit_index, output bit done);
    /*verilator no_inline_task*/
    logic [1023:0] old_value = '0;
    logic [1023:0] new_value = '0;
    int unsigned waited = 0;
    int unsigned slot = 0;
    bit live = 0;
    done = 0;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
`ifndef ULM_TB_NO_FAULTS
    while (!live && waited < FMT_STRIKE_WAIT) begin
      @(negedge clk);
      waited++;
      slot = `TB_FMT.send_slot;
      case (target)
        FMT_STRIKE_WORD, FMT_STRIKE_WORD_COPY:
        live = `TB_FMT_SENDER.word_valid === 1'b1 && `TB_FMT_SENDER.word_is_crc === 1'b0;
        FMT_STRIKE_INTEGRAL_FETCH:
        live = `TB_FMT_SENDER.arrive.valid === 1'b1 && `TB_FMT_SENDER.arrive.section == 4'b1001;
        FMT_STRIKE_HEADER_FETCH:
        live = `TB_FMT_SENDER.arrive.valid === 1'b1 && `TB_FMT_SENDER.arrive.section == FMT_SEC_HEADER &&
            `TB_FMT_SENDER.arrive.idx == 4;
        FMT_STRIKE_SLOT_READ, FMT_STRIKE_DESCRIPTOR:
        live = `TB_FMT_SENDER.arrive.valid === 1'b1 && `TB_FMT_SENDER.arrive.section == FMT_SEC_BUNCH &&
            `TB_FMT_SENDER.arrive.idx == 20;
        FMT_STRIKE_WORD_FLAGS: live = `TB_FMT_SENDER.word_valid === 1'b1 && `TB_FMT_SENDER.word_is_crc === 1'b1;
        FMT_STRIKE_BITMAP_WRITE: begin
          for (int s = 0; s < ulm_pkg::NUM_REC_SLOTS; s++) begin
            if (!live && `TB_FMT_FIELDS.write_q[s] === 1'b1 && `TB_FMT_FIELDS.write_addr_q[s] == 33) begin
              live = 1;
              slot = s;
            end
          end
        end
        FMT_STRIKE_PROGRESS: begin
          for (int s = 0; s < ulm_pkg::NUM_REC_SLOTS; s++) begin
            if (!live && `TB_FMT.is_fill[s] === 1'b1 && `TB_FMT_GUARD.guard.progress[s] > 100) begin
              live = 1;
              slot = s;
            end
          end
        end
        FMT_STRIKE_JOB: live = `TB_FMT.job_request[0] === 1'b1;
        FMT_STRIKE_IDLE_FIFO: live = `TB_FMT_SENDER.record_open === 1'b0 && `TB_FMT.send_state == 3'b000;
        FMT_STRIKE_RECORD_STATE, FMT_STRIKE_RECORD_FLAGS:
        live = `TB_FMT_SENDER.record_open === 1'b1 && `TB_FMT_SENDER.section == FMT_SEC_BUNCH;
        FMT_STRIKE_AUX_HOLD_COPY, FMT_STRIKE_AUX_HOLD_VOTED:
        live = `TB_FMT_SENDER.arrive.valid === 1'b1 && `TB_FMT_SENDER.arrive.section == FMT_SEC_AUX &&
            `TB_FMT_SENDER.arrive.idx == ulm_pkg::REC_AUX_WORDS * FMT_AUX_STRIKE_BUNCH +
            ((target == FMT_STRIKE_AUX_HOLD_COPY) ? FMT_AUX_COPY_WORD : FMT_AUX_STRIKE_WORD);
        FMT_STRIKE_EVENT: live = `TB_FMT.send_state == 3'b101 && `TB_FMT.event_state.sender_pending === 1'b0;
        FMT_STRIKE_ACCESS: begin
          for (int s = 0; s < ulm_pkg::NUM_REC_SLOTS; s++) begin
            if (!live && fmt_ag_write(s)) begin
              live = 1;
              slot = s;
            end
          end
        end
        FMT_STRIKE_READ_RETURN: begin
          for (int s = 0; s < ulm_pkg::NUM_REC_SLOTS; s++) begin
            if (!live && fmt_ag_return(s)) begin
              live = 1;
              slot = s;
            end
          end
        end
        // A read of the last pass, whose raw value gives the bunch's corrected value directly
        FMT_STRIKE_AG_READ_DATA: begin
          for (int s = 0; s < ulm_pkg::NUM_REC_SLOTS; s++) begin
            if (!live && fmt_ag_return(s) && `ULM_AG_UNIT.last_pass_q === 1'b1 && `ULM_AG_UNIT.bunch_q > 20) begin
              live = 1;
              slot = s;
            end
          end
        end
        default: live = `TB_FMT.is_ready != 0 && `TB_FMT.send_state == 3'b000;
      endcase
    end
    if (!live) begin
      test_errors++;
      $error("%s never held a value within %0d cycles", target.name(), FMT_STRIKE_WAIT);
      return;
    end
    if (target == FMT_STRIKE_AUX_HOLD_VOTED) begin
      // Forced for one edge, at which the refresh writes it into all three copies
      old_value = 1024'(`TB_FMT_SENDER.aux_hold_ok);
      fmt_voted_value = ~`TB_FMT_SENDER.aux_hold_ok;
      ->fmt_voted_force;
      #(FLIP_SETTLE);
      new_value = 1024'(`TB_FMT_SENDER.aux_hold_ok);
      @(negedge clk);
      ->fmt_voted_release;
      #(FLIP_SETTLE);
    end else begin
      request_flip(FLIP_UNIT_FMT, target, slot, bit_index, old_value, new_value);
    end
`endif
    // A path that no longer names the register can leave it unchanged without a compile error
    if (128'(old_value) === 128'(new_value)) begin
      test_errors++;
      $error("the flip left %s at %0h", target.name(), 128'(old_value));
      return;
    end
    flips_done++;
    done = 1;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s (slot %0d), %0h to %0h", cycles, env.crossing, bit_index,
             target.name(), slot, 128'(old_value), 128'(new_value));
  endtask

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_FMT) begin
      case (fmt_strike_e'(flip_site))
        FMT_STRIKE_WORD: `TB_SITE_FLIP(`TB_FMT_SENDER.word_q)
        FMT_STRIKE_WORD_COPY: `TB_SITE_FLIP(`TB_FMT_SENDER.u_word_copy.state)
        FMT_STRIKE_INTEGRAL_FETCH: `TB_SITE_FLIP(`TB_FMT_SENDER.integral_q)
        FMT_STRIKE_HEADER_FETCH: `TB_SITE_FLIP(`TB_FMT_SENDER.header_q)
        FMT_STRIKE_SLOT_READ, FMT_STRIKE_AG_READ_DATA: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`TB_FMT.g_slot[0].u_ram.rdata)
          else `TB_SITE_FLIP(`TB_FMT.g_slot[1].u_ram.rdata)
        end
        FMT_STRIKE_DESCRIPTOR: `TB_SITE_FLIP(`TB_FMT_SENDER.u_desc.g_copy[1].u_copy.state)
        FMT_STRIKE_WORD_FLAGS: `TB_SITE_FLIP(`TB_FMT_SENDER.u_word_flags.g_copy[0].u_copy.state)
        FMT_STRIKE_BITMAP_WRITE: `TB_SITE_FLIP(`TB_FMT_FIELDS.write_addr_q[flip_site_index])
        FMT_STRIKE_PROGRESS: begin
          `TB_SITE_FLIP_BIT(`TB_FMT_GUARD.u_state.g_copy[2].u_copy.state,
                            FMT_PROGRESS_LOW + FMT_PROGRESS_W * flip_site_index + flip_site_bit)
        end
        FMT_STRIKE_JOB: `TB_SITE_FLIP(`TB_FMT.u_job_request.g_copy[1].u_copy.state)
        FMT_STRIKE_EVENT: `TB_SITE_FLIP(`TB_FMT.u_events.g_copy[0].u_copy.state)
        FMT_STRIKE_ACCESS: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`TB_FMT.g_slot[0].u_ram.u_access.g_copy[0].u_copy.state)
          else `TB_SITE_FLIP(`TB_FMT.g_slot[1].u_ram.u_access.g_copy[0].u_copy.state)
        end
        FMT_STRIKE_READ_RETURN: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`TB_FMT.g_slot[0].u_ram.u_read.g_copy[2].u_copy.state)
          else `TB_SITE_FLIP(`TB_FMT.g_slot[1].u_ram.u_read.g_copy[2].u_copy.state)
        end
        FMT_STRIKE_SKIP_COUNT: `TB_SITE_FLIP(`TB_FMT.u_skip.count)
        FMT_STRIKE_SKIP_OPERAND: `TB_SITE_FLIP(`TB_FMT.u_skip.addend_q)
        FMT_STRIKE_IDLE_FIFO: `TB_SITE_FLIP(`TB_FMT_SENDER.fifo_count)
        FMT_STRIKE_RECORD_STATE: `TB_SITE_FLIP(`TB_FMT_SENDER.u_record_state.g_copy[1].u_copy.state)
        FMT_STRIKE_RECORD_FLAGS: `TB_SITE_FLIP(`TB_FMT_SENDER.u_record_flags.g_copy[2].u_copy.state)
        FMT_STRIKE_AUX_HOLD_COPY: `TB_SITE_FLIP(`TB_FMT_SENDER.u_aux_hold_ok.g_copy[2].u_copy.state)
        default: `TB_SITE_FLIP(`TB_FMT.u_send_control.g_copy[0].u_copy.state)
      endcase
    end
  end

  // The voted value of the sender's auxiliary read flag, held by a force across one edge
  always @(fmt_voted_force) force `TB_FMT_SENDER.u_aux_hold_ok.q = fmt_voted_value;

  always @(fmt_voted_release) release `TB_FMT_SENDER.u_aux_hold_ok.q;
`endif

  // A flip in one of these registers raises no timeout or illegal state
  int fmt_quiet_codes[$] = '{EV_TIMEOUT, EV_ILLEGAL};

  // STRUCK RUN
  // The records are judged as the upset campaign judges them, against the fault-free model. The strike
  // waits for the record of the last nibble read out, or for its readout.
  task automatic fmt_exposure(fmt_strike_e target, int unsigned bit_index, int expected_outcome, int expected_code,
                              string expected_flag);
    /*verilator no_inline_task*/
    string units[$] = '{"u_formatter"};
    string classes[$] = '{"ff"};
    bit done;
    bit [31:0] count;
    longint deadline;

    short_orbit(80);
    hardware_reset();
    configure();
    start_run();
    upset = new(units, classes);
    upset.empty = new[cfg.fill.size()];
    foreach (cfg.fill[b]) upset.empty[b] = !cfg.fill[b];
    last_number = -1;
    skip_adjust = 0;
    strike_open = 0;
    upset_active = 1;

    // Nibble 1 is read out and sent while nibble 2 is counted
    wait_nibbles(2);
    struck_first = env.last_finished.number;
    struck_last = struck_first;
    strike_outcome = upset.NONE;
    strike_why = "";
    strike_rule_only = 0;
    strike_raw_moved = 0;
    strike_next_seen = 0;
    strike_marked = 0;
    strike_open = 1;
    pause_processing_checkers();
    fmt_strike(target, bit_index, done);
    if (!done) begin
      upset_active = 0;
      return;
    end

    deadline = cycles + 4 * nibble_cycles();
    while (!strike_next_seen && cycles < deadline) @(posedge clk);
    if (!strike_next_seen) strike_note(upset.HANG, "no record after the struck nibble");
    resume_processing_checkers();
    stop_run();
    drain();
    upset_active = 0;
    strike_open = 0;
    env.readout.expected.delete();

    $display("nibble %0d struck: outcome %s (%s)", struck_first, ulm_upset_check::outcome_name(strike_outcome),
             strike_why);
    if (strike_outcome != expected_outcome) begin
      test_errors++;
      $error("%s: the struck record is %s, expected %s (%s)", target.name(),
             ulm_upset_check::outcome_name(strike_outcome), ulm_upset_check::outcome_name(expected_outcome),
             strike_why);
    end else if (expected_flag != "" && !has_word(words_of(strike_why), expected_flag)) begin
      test_errors++;
      $error("%s: the struck record shows '%s', expected %s", target.name(), strike_why, expected_flag);
    end
    if (expected_code >= 0) begin
      read_reg(REG_EM_COUNTER + 10'(expected_code), count);
      $display("%s: %0d events of code %0d", target.name(), count, expected_code);
      if (count == 0) begin
        test_errors++;
        $error("%s: no event of code %0d was counted", target.name(), expected_code);
      end
    end
    foreach (fmt_quiet_codes[i]) begin
      read_reg(REG_EM_COUNTER + 10'(fmt_quiet_codes[i]), count);
      if (count != 0) begin
        test_errors++;
        $error("%s: %0d events of code %0d after an outvoted or checked upset", target.name(), count,
               fmt_quiet_codes[i]);
      end
    end
  endtask

  // SKIP COUNTER
  // The sink is held, so the nibble after two held records finds no slot and its loss is added to the
  // skip count. The strike falls on the operand while the loss is served, or on the count in the cycle
  // after it changed. The next nibble that claims a slot must show the count with header_parity.
  localparam int FMT_SKIP_WAIT = 4_000_000;

  task automatic fmt_skip_strike(bit on_count, int unsigned bit_index, output bit done, output longint failed);
    /*verilator no_inline_task*/
    logic [1023:0] old_value = '0;
    logic [1023:0] new_value = '0;
    int unsigned waited = 0;
    bit live = 0;
    done = 0;
    failed = -1;
`ifndef ULM_TB_NO_FAULTS
    while (!live && waited < FMT_SKIP_WAIT) begin
      @(negedge clk);
      waited++;
      if (on_count) live = `TB_FMT.u_skip.changed_q === 1'b1 && `TB_FMT.u_skip.count != 0;
      else live = `TB_FMT.u_skip.serving_q === 1'b1;
    end
    if (!live) begin
      test_errors++;
      $error("the skip counter never changed within %0d cycles", FMT_SKIP_WAIT);
      return;
    end
    request_flip(FLIP_UNIT_FMT, on_count ? FMT_STRIKE_SKIP_COUNT : FMT_STRIKE_SKIP_OPERAND, 0, bit_index, old_value,
                 new_value);
`endif
    if (128'(old_value) === 128'(new_value)) begin
      test_errors++;
      $error("the flip left the skip counter at %0h", 128'(old_value));
      return;
    end
    flips_done++;
    done = 1;
    failed = env.last_finished.number;
    $display("cycle %0d crossing %0d: flipped bit %0d of the skip %s after nibble %0d, %0h to %0h", cycles,
             env.crossing, bit_index, on_count ? "count" : "operand", failed, 128'(old_value), 128'(new_value));
  endtask

  task automatic fmt_skip_exposure(bit on_count, int unsigned bit_index);
    /*verilator no_inline_task*/
    string units[$] = '{"u_formatter"};
    string classes[$] = '{"ff"};
    bit done;
    bit [31:0] count;
    longint failed;
    longint deadline;

    short_orbit(80);
    hardware_reset();
    configure();
    env.sink.hold = 1;
    start_run();
    upset = new(units, classes);
    upset.empty = new[cfg.fill.size()];
    foreach (cfg.fill[b]) upset.empty[b] = !cfg.fill[b];
    last_number = -1;
    skip_adjust = 0;
    upset_active = 1;
    strike_outcome = upset.NONE;
    strike_why = "";
    strike_rule_only = 0;
    strike_raw_moved = 0;
    strike_next_seen = 0;
    strike_marked = 0;
    struck_first = env.nibble_number + 1000;
    struck_last = struck_first;
    strike_open = 1;
    fmt_skip_strike(on_count, bit_index, done, failed);
    if (!done) begin
      env.sink.hold = 0;
      upset_active = 0;
      return;
    end
    struck_first = failed + 1;
    struck_last = struck_first;
    env.sink.hold = 0;

    deadline = cycles + 4 * nibble_cycles();
    while (!strike_next_seen && cycles < deadline) @(posedge clk);
    if (!strike_next_seen) strike_note(upset.HANG, "no record after the struck nibble");
    stop_run();
    drain();
    upset_active = 0;
    strike_open = 0;
    env.readout.expected.delete();

    $display("nibble %0d struck: outcome %s (%s)", struck_first, ulm_upset_check::outcome_name(strike_outcome),
             strike_why);
    if (strike_outcome != ulm_upset_check::FLAGGED || !has_word(words_of(strike_why), "header_parity")) begin
      test_errors++;
      $error("skip %s: the struck record is %s (%s), expected flagged with header_parity",
             on_count ? "count" : "operand", ulm_upset_check::outcome_name(strike_outcome), strike_why);
    end
    if (env.nibbles_dropped != 1) begin
      test_errors++;
      $error("%0d nibbles dropped, expected exactly 1", env.nibbles_dropped);
    end
    read_reg(REG_EM_COUNTER + 10'(EV_PARITY), count);
    if (count == 0) begin
      test_errors++;
      $error("skip %s: no EV_PARITY counted", on_count ? "count" : "operand");
    end
  endtask

  // SLOT HELD IN CORRECT AT N = 4
  // The done pulse of the struck nibble's correction is lost, so its slot waits in CORRECT until the
  // formatter's progress bound of 32 (2L + K + 144) cycles. The timeout must fall inside the next
  // nibble, so the reinit at its end frees the held slot before the next readout claims one. Only the
  // struck nibble may be lost.
  localparam logic [3:0] FMT_SLOT_CORRECT = 4'b0101;
  localparam int unsigned FMT_TIMEOUT_SLACK = 16;  // hand-over before the job start, guard latency

  task automatic fmt_held_correct(int unsigned length);
    /*verilator no_inline_task*/
    string units[$] = '{"u_formatter"};
    string classes[$] = '{"ff"};
    int unsigned slot;
    ulm_nibble struck;
    bit missing;
    longint unsigned job_cycle;
    longint unsigned bound;
    longint unsigned held;

    require_faults(missing);
    if (missing) return;
    scan_settings(length, 4, TB_MAX_K);
    cfg.randomize_aux();
    cfg.sec_aux = 1;
    env.sink.stall_permille = 900;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    check_reg(REG_SCAN_CONTROL, 32'h1, "scan mode");
    start_run();
    upset = new(units, classes);
    upset.empty = new[cfg.fill.size()];
    foreach (cfg.fill[b]) upset.empty[b] = !cfg.fill[b];
    last_number = -1;
    skip_adjust = 0;
    strike_open = 0;
    upset_active = 1;

    // The nibble read out here is struck in its correction
    wait_nibbles(2);
    later_matched = 0;
    struck = env.last_finished;
    struck_first = struck.number;
    struck_last = struck_first;
    strike_outcome = upset.NONE;
    strike_why = "";
    strike_rule_only = 0;
    strike_raw_moved = 0;
    strike_next_seen = 0;
    strike_marked = 0;
    strike_open = 1;
    wait_job_start(slot);
    job_cycle = cycles;
    $display("cycle %0d: job start in orbit %0d bunch %0d of the nibble", cycles, env.orbit_in_nibble, env.bunch);
    if (env.last_finished.number != struck_first) begin
      test_errors++;
      $error("nibble %0d finished before the correction of nibble %0d started", env.last_finished.number,
             struck_first);
    end
    @(negedge clk);
    hold_low(HOLD_JOB_DONE);
    pause_processing_checkers();
    do @(posedge clk); while (`ULM_JOB.busy === 1'b1);
    clocks(4);
    @(negedge clk);
    release_hold(HOLD_JOB_DONE);
    if (`ULM_SLOT_STATE(slot) !== FMT_SLOT_CORRECT) begin
      test_errors++;
      $error("slot %0d is in state %b after the lost done, expected CORRECT", slot, `ULM_SLOT_STATE(slot));
    end
    $display("cycle %0d crossing %0d: done of nibble %0d lost, slot %0d held in CORRECT", cycles, env.crossing,
             struck_first, slot);

    // The model must not count the held slot as busy when the next nibbles claim
    report_drop(struck, 0);

    // Timeout at the bound, inside the next nibble
    bound = 32 * (2 * longint'(cfg.orbit_len) + longint'(cfg.afterglow_k) + 144);
    while (`ULM_FMT_FAULT !== 1'b1 && cycles < job_cycle + bound + FMT_TIMEOUT_SLACK) @(posedge clk);
    held = cycles - job_cycle;
    $display("cycle %0d: formatter fault %0d cycles after the job start, bound %0d, orbit %0d bunch %0d of the nibble",
             cycles, held, bound, env.orbit_in_nibble, env.bunch);
    if (`ULM_FMT_FAULT !== 1'b1 || held + FMT_TIMEOUT_SLACK < bound) begin
      test_errors++;
      $error("formatter fault %0b %0d cycles after the job start, expected within %0d of %0d", `ULM_FMT_FAULT,
             held, FMT_TIMEOUT_SLACK, bound);
    end
    if (env.last_finished.number != struck_first) begin
      test_errors++;
      $error("nibble %0d finished before the timeout of nibble %0d", env.last_finished.number, struck_first);
    end

    // Reinit at the end of the next nibble
    wait_nibbles(3);
    resume_processing_checkers();
    wait_nibbles(2);
    stop_run();
    drain();
    upset_active = 0;
    strike_open = 0;
    env.readout.expected.delete();

    $display("nibble %0d struck: outcome %s (%s), %0d records received, %0d after the struck nibble exact",
             struck_first, ulm_upset_check::outcome_name(strike_outcome), strike_why, env.scoreboard.received,
             later_matched);
    if (strike_outcome > ulm_upset_check::FLAGGED) begin
      test_errors++;
      $error("slot held in CORRECT: %s (%s), expected only the struck nibble lost",
             ulm_upset_check::outcome_name(strike_outcome), strike_why);
    end
    check_event(EV_TIMEOUT, 1, "formatter timeout");
    check_event(EV_ILLEGAL, 0, "no illegal state");
  endtask

  // AUXILIARY READ FLAG
  // The sender's flag that the auxiliary read returned is struck twice in one scan run of 16-orbit
  // nibbles at L = 80 with the auxiliary section on, each time while a bunch's words arrive. One
  // flipped copy is outvoted and rewritten at the next edge, and its record is exact. The voted value
  // forced to 0 for one edge is written into all three copies, as if they had all flipped. The bunch
  // is then sent as after a read that did not return: its status is ECC_UNCORR, every other word is
  // as the model gives it, the CRC word is good and one EV_PARITY (field 5) is raised. The model has
  // no such read, so the status word is checked here. Every later record is exact.
  function automatic void fmt_aux_lost_check(int unsigned bunch);
    int unsigned length;
    int unsigned status_word;
    int unsigned wrong;
    if (struck_expected == null) begin
      test_errors++;
      $error("no struck record was judged");
      return;
    end
    length = struck_expected.words[3][12:0];
    status_word = ulm_upset_check::aux_first(length) + ulm_pkg::REC_AUX_WORDS * (bunch + 1) - 1;
    if (struck_words.size() != struck_expected.length() || !ulm_upset_check::crc_good(struck_words)) begin
      test_errors++;
      $error("struck record of %0d words, %0d expected, CRC %s", struck_words.size(), struck_expected.length(),
             ulm_upset_check::crc_good(struck_words) ? "good" : "bad");
      return;
    end
    if (struck_words[status_word][31:30] != ulm_pkg::ECC_UNCORR) begin
      test_errors++;
      $error("bunch %0d has status %0d, expected ECC_UNCORR", bunch, struck_words[status_word][31:30]);
    end
    wrong = 0;
    for (int i = 0; i < int'(struck_expected.length()) - 1; i++) begin
      bit [31:0] want = (i == 5) ? struck_expected.words[i] + skip_adjust : struck_expected.words[i];
      bit [31:0] diff = (struck_words[i] ^ want) & struck_expected.care[i];
      if (i == int'(status_word)) diff[31:30] = 2'b00;
      if (diff != 0) begin
        wrong++;
        $error("struck record word %0d is %08h, expected %08h", i, struck_words[i], want);
      end
    end
    test_errors += wrong;
  endfunction

  task automatic fmt_aux_hold_phase(fmt_strike_e target, int expected_outcome, string expected_flag,
                                    output bit done);
    /*verilator no_inline_task*/
    longint deadline;
    struck_first = env.last_finished.number;
    struck_last = struck_first;
    strike_outcome = upset.NONE;
    strike_why = "";
    strike_rule_only = 0;
    strike_raw_moved = 0;
    strike_next_seen = 0;
    strike_marked = 0;
    strike_open = 1;
    struck_expected = null;
    pause_processing_checkers();
    fmt_strike(target, 0, done);
    if (!done) return;
`ifndef ULM_TB_NO_FAULTS
    if (target == FMT_STRIKE_AUX_HOLD_COPY) begin
      logic [2:0] copies;
      if (`TB_FMT_SENDER.aux_hold_ok !== 1'b1) begin
        test_errors++;
        $error("the voted auxiliary read flag is %b with one copy flipped", `TB_FMT_SENDER.aux_hold_ok);
      end
      @(negedge clk);
      copies = {`TB_FMT_SENDER.u_aux_hold_ok.g_copy[2].u_copy.state, `TB_FMT_SENDER.u_aux_hold_ok.g_copy[1].u_copy.state,
                `TB_FMT_SENDER.u_aux_hold_ok.g_copy[0].u_copy.state};
      if (copies !== 3'b111) begin
        test_errors++;
        $error("the flipped copy of the auxiliary read flag was not rewritten, copies %b", copies);
      end
    end
`endif
    deadline = cycles + 4 * nibble_cycles();
    while (!strike_next_seen && cycles < deadline) @(posedge clk);
    if (!strike_next_seen) strike_note(upset.HANG, "no record after the struck nibble");
    resume_processing_checkers();
    $display("nibble %0d struck: outcome %s (%s)", struck_first, ulm_upset_check::outcome_name(strike_outcome),
             strike_why);
    if (strike_outcome != expected_outcome) begin
      test_errors++;
      $error("%s: the struck record is %s, expected %s (%s)", target.name(),
             ulm_upset_check::outcome_name(strike_outcome), ulm_upset_check::outcome_name(expected_outcome),
             strike_why);
    end else if (expected_flag != "" && !has_word(words_of(strike_why), expected_flag)) begin
      test_errors++;
      $error("%s: the struck record shows '%s', expected %s", target.name(), strike_why, expected_flag);
    end
    if (target == FMT_STRIKE_AUX_HOLD_VOTED) fmt_aux_lost_check(FMT_AUX_STRIKE_BUNCH);
  endtask

  task automatic fmt_aux_hold_exposure();
    /*verilator no_inline_task*/
    string units[$] = '{"u_formatter"};
    string classes[$] = '{"ff"};
    bit done;
    bit [31:0] count;

    scan_settings(80, 4, $urandom_range(0, 16));
    cfg.randomize_aux();
    cfg.sec_aux = 1;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    upset = new(units, classes);
    upset.empty = new[cfg.fill.size()];
    foreach (cfg.fill[b]) upset.empty[b] = !cfg.fill[b];
    last_number = -1;
    skip_adjust = 0;
    strike_open = 0;
    upset_active = 1;

    // A copy, on the record of the nibble just ended; a later record that differs is an error
    wait_nibbles(2);
    fmt_aux_hold_phase(FMT_STRIKE_AUX_HOLD_COPY, ulm_upset_check::NONE, "", done);
    strike_open = 0;
    // The voted value, on the record of the next nibble to end
    if (done) begin
      wait_nibbles(1);
      fmt_aux_hold_phase(FMT_STRIKE_AUX_HOLD_VOTED, ulm_upset_check::FLAGGED, "aux_status", done);
    end
    if (!done) begin
      upset_active = 0;
      return;
    end
    stop_run();
    drain();
    upset_active = 0;
    if (strike_outcome > ulm_upset_check::FLAGGED) begin
      test_errors++;
      $error("a record after the struck ones: %s (%s)", ulm_upset_check::outcome_name(strike_outcome), strike_why);
    end
    strike_open = 0;
    env.readout.expected.delete();

    read_reg(REG_EM_COUNTER + 10'(EV_PARITY), count);
    $display("%0d events of code %0d", count, EV_PARITY);
    if (count != 1) begin
      test_errors++;
      $error("%0d events of code %0d, expected one for the record with the voted flag flipped", count, EV_PARITY);
    end
    foreach (fmt_quiet_codes[i]) begin
      read_reg(REG_EM_COUNTER + 10'(fmt_quiet_codes[i]), count);
      if (count != 0) begin
        test_errors++;
        $error("%0d events of code %0d after the auxiliary read flag upsets", count, fmt_quiet_codes[i]);
      end
    end
  endtask

  task automatic run_fmt_exposure_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "fmt_upset_word_register": fmt_exposure(FMT_STRIKE_WORD, 9, ulm_upset_check::FLAGGED, EV_PARITY, "bad");
      "fmt_upset_word_copy": fmt_exposure(FMT_STRIKE_WORD_COPY, 30, ulm_upset_check::FLAGGED, EV_PARITY, "bad");
      "fmt_upset_integral_fetch": fmt_exposure(FMT_STRIKE_INTEGRAL_FETCH, 4, ulm_upset_check::FLAGGED, EV_PARITY, "bad");
      "fmt_upset_header_fetch": fmt_exposure(FMT_STRIKE_HEADER_FETCH, 17, ulm_upset_check::FLAGGED, EV_PARITY, "bad");
      "fmt_upset_slot_read": fmt_exposure(FMT_STRIKE_SLOT_READ, 3, ulm_upset_check::FLAGGED, EV_PARITY, "bad");
      "fmt_upset_descriptor_copy": fmt_exposure(FMT_STRIKE_DESCRIPTOR, 2, ulm_upset_check::NONE, -1, "");
      "fmt_upset_word_flags_copy": fmt_exposure(FMT_STRIKE_WORD_FLAGS, 0, ulm_upset_check::NONE, -1, "");
      "fmt_upset_bitmap_write": fmt_exposure(FMT_STRIKE_BITMAP_WRITE, 2, ulm_upset_check::FLAGGED, EV_PARITY, "untrusted");
      "fmt_upset_progress_copy": fmt_exposure(FMT_STRIKE_PROGRESS, 20, ulm_upset_check::NONE, -1, "");
      "fmt_upset_idle_send_copy": fmt_exposure(FMT_STRIKE_SEND_IDLE, 2, ulm_upset_check::NONE, -1, "");
      "fmt_upset_job_request_copy":
      fmt_exposure(FMT_STRIKE_JOB, ulm_pkg::NTAG_W + 1, ulm_upset_check::NONE, -1, "");
      "fmt_upset_slot_access_copy":
      fmt_exposure(FMT_STRIKE_ACCESS, FMT_ACCESS_ADDR_LOW + 3, ulm_upset_check::NONE, -1, "");
      "fmt_upset_read_return_copy":
      fmt_exposure(FMT_STRIKE_READ_RETURN, FMT_READ_VALID, ulm_upset_check::NONE, -1, "");
      "fmt_upset_ag_read_data": fmt_exposure(FMT_STRIKE_AG_READ_DATA, FMT_RAW_UNIT_BIT, ulm_upset_check::FLAGGED,
                                                   int'(ulm_pkg::EV_SLOT_DBE), "slot_dbe");
      "fmt_upset_event_copy": begin
        fmt_quiet_codes.push_back(EV_PARITY);
        fmt_exposure(FMT_STRIKE_EVENT, FMT_EVENT_SENDER_PENDING, ulm_upset_check::NONE, -1, "");
      end
      "fmt_upset_skip_operand": fmt_skip_exposure(0, 3);
      "fmt_upset_skip_count": fmt_skip_exposure(1, 2);
      "fmt_upset_idle_fifo_count": fmt_exposure(FMT_STRIKE_IDLE_FIFO, 3, ulm_upset_check::NONE, -1, "");
      "fmt_upset_record_state_copy": fmt_exposure(FMT_STRIKE_RECORD_STATE, 1, ulm_upset_check::NONE, -1, "");
      // Bit 1 of the record flags is record_bad, bit 0 fail_raised.
      "fmt_upset_record_bad_copy": fmt_exposure(FMT_STRIKE_RECORD_FLAGS, 1, ulm_upset_check::NONE, -1, "");
      "fmt_upset_fail_raised_copy": fmt_exposure(FMT_STRIKE_RECORD_FLAGS, 0, ulm_upset_check::NONE, -1, "");
      "fmt_upset_aux_hold_copy": fmt_aux_hold_exposure();
      "fmt_upset_held_correct_n4": fmt_held_correct(256);
      "fmt_upset_held_correct_n4_full_orbit": fmt_held_correct(TB_NUM_SLOTS);
      "fmt_upset_held_correct_n4_orbit80": fmt_held_correct(80);
      default: found = 0;
    endcase
  endtask

