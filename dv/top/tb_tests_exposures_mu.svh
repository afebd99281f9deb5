  // MU UNIT UPSET TESTS
  // One bit of a mu unit register is flipped while it holds a value of the readout. The struck
  // nibble's record must be exact or flagged, and the next record exact.

  // REGISTERS STRUCK
`define TB_MU_FRONT(copy) tb_top.dut.u_mu.g_front[copy].u_front
`define TB_MU_BUNCH(copy) tb_top.dut.u_mu.g_bunch[copy].u_bunch
`define TB_MU_INTEG tb_top.dut.u_mu.u_integ
`define TB_MU_LOAD_TAG tb_top.dut.u_mu.u_gains.u_load_tag.q
`define TB_MU_DRAIN tb_top.dut.u_mu.u_drain.q
`define TB_MU_STATE tb_top.dut.u_mu.state
`define TB_FILL tb_top.dut.fill
`define TB_BOUNDARY tb_top.dut.u_err_mgr.boundary
`define TB_MU_STRAY tb_top.dut.u_mu.u_stray
`define TB_MU_EVENT_COPY tb_top.dut.u_mu.u_events.u_output.g_copy[1].u_copy.state
`define TB_MU_HANDOVER_COPY tb_top.dut.u_mu.u_handover.g_copy[0].u_copy.state

  typedef enum int {
    MU_STRIKE_READ_DATA,
    MU_STRIKE_CHECKED_WORD,
    MU_STRIKE_FIFO_HEAD,
    MU_STRIKE_BUFFER,
    MU_STRIKE_SELECT_MU,
    MU_STRIKE_LANE_OUTPUT,
    MU_STRIKE_ADD_VALID,
    MU_STRIKE_BUNCH_SUM,
    MU_STRIKE_CLOSED_SUM,
    MU_STRIKE_LOAD_TAG,
    MU_STRIKE_INT_OUTPUT,
    MU_STRIKE_START_FAULT,
    MU_STRIKE_FAULT_BEFORE_START,
    MU_STRIKE_STRAY_SELECT,
    MU_STRIKE_STRAY_COMPARE,
    MU_STRIKE_STRAY_LIMIT,
    MU_STRIKE_STRAY_BAND,
    MU_STRIKE_INTEGRAL_EVENT,
    MU_STRIKE_SATURATION_EVENT,
    MU_STRIKE_IDLE_EVENT,
    MU_STRIKE_EVENT_OUTPUT,
    MU_STRIKE_HANDOVER
  } mu_strike_e;

  // Stray states and sweeps, as numbered in the unit
  localparam int MU_STRAY_RANK = 1;
  localparam int MU_STRAY_BOUNDS_LOW = 6;
  localparam int MU_STRAY_BAND = 8;
  localparam int MU_STRAY_SWEEPS = 8;
  localparam int MU_EVENT_VALID_BIT = $bits(ulm_pkg::ulm_event_t);  // above the event in the output register
  localparam int MU_LIMIT_BIT = 21;

  localparam int MU_STRIKE_WAIT = 20_000;  // cycles to find the register holding a value

  // Wait for the register to hold a live value, then flip one bit of it between two edges
  task automatic mu_strike(mu_strike_e target, int unsigned copy, int unsigned bit_index, output bit done);
    /*verilator no_inline_task*/
    logic [1023:0] old_value = '0;
    logic [1023:0] new_value = '0;
    int unsigned index = copy;
    int unsigned chosen = bit_index;
    int unsigned waited = 0;
    bit live = 0;
    bit handed = 0;
    logic [$bits(ulm_pkg::ulm_event_t):0] mu_event;
    done = 0;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
`ifndef ULM_TB_NO_FAULTS
    // Past the recovery boundary of the readout's crossing, so that no reinit clears the fault
    // before the readout starts
    if (target == MU_STRIKE_FAULT_BEFORE_START) begin
      while (`TB_BOUNDARY !== 1'b1 && waited < MU_STRIKE_WAIT) begin
        @(negedge clk);
        waited++;
      end
      repeat (2) @(negedge clk);
      live = tb_top.dut.rdo.start !== 1'b1 && int'(`TB_MU_STATE) == 0 && !tb_top.dut.u_mu.fault;
      if (!live) begin
        test_errors++;
        $error("the readout started within two cycles of the boundary");
        return;
      end
    end
    while (!live && waited < MU_STRIKE_WAIT) begin
      @(negedge clk);
      waited++;
      case (target)
        MU_STRIKE_READ_DATA: live = `TB_MU_FRONT(0).read_valid === 1'b1;
        MU_STRIKE_CHECKED_WORD: live = copy == 0 ? `TB_MU_FRONT(0).word_valid === 1'b1
                                                 : `TB_MU_FRONT(1).word_valid === 1'b1;
        MU_STRIKE_FIFO_HEAD: live = `TB_MU_FRONT(0).u_input.level >= 2;
        MU_STRIKE_BUFFER: live = `TB_MU_FRONT(0).buffered != 0;
        MU_STRIKE_SELECT_MU: live = `TB_MU_FRONT(0).g_lane[1].u_lane.select_valid === 1'b1;
        MU_STRIKE_LANE_OUTPUT: live = `TB_MU_FRONT(1).g_lane[2].u_lane.out_result.valid === 1'b1;
        MU_STRIKE_ADD_VALID: live = `TB_MU_INTEG.add_valid != 0;
        MU_STRIKE_BUNCH_SUM: live = `TB_MU_BUNCH(0).acc_count != 0 && `TB_MU_BUNCH(0).step_close === 1'b0;
        MU_STRIKE_CLOSED_SUM: live = `TB_MU_BUNCH(1).closed_valid === 1'b1;
        MU_STRIKE_LOAD_TAG: live = int'(`TB_MU_STATE) == 1;  // S_RUN
        MU_STRIKE_INT_OUTPUT: live = `TB_FILL.int_wr === 1'b1 && `TB_FILL.int_idx == 6'd20;
        MU_STRIKE_STRAY_SELECT: begin
          live = int'(`TB_MU_STRAY.state) == MU_STRAY_RANK && `TB_MU_STRAY.step >= 1
              && `TB_MU_STRAY.step <= MU_STRAY_SWEEPS && `TB_MU_STRAY.select_clean[0] === 1'b1
              && `TB_MU_STRAY.selected[0] != 0;
        end
        MU_STRIKE_STRAY_COMPARE: begin
          live = int'(`TB_MU_STRAY.state) == MU_STRAY_RANK && `TB_MU_STRAY.step >= 2
              && `TB_MU_STRAY.clean_q != 0;
        end
        MU_STRIKE_STRAY_LIMIT: live = int'(`TB_MU_STRAY.state) == MU_STRAY_BOUNDS_LOW;
        MU_STRIKE_STRAY_BAND: live = int'(`TB_MU_STRAY.state) == MU_STRAY_BAND;
        MU_STRIKE_INTEGRAL_EVENT: live = int'(`TB_MU_STATE) == 1 && `TB_MU_INTEG.event_valid === 1'b0;
        MU_STRIKE_SATURATION_EVENT: live = int'(`TB_MU_STATE) == 1 && `TB_MU_BUNCH(1).sat_valid === 1'b0;
        // Idle after the struck nibble's hand-over, while its map may still be open
        MU_STRIKE_IDLE_EVENT: begin
          if (`TB_FILL.done === 1'b1) handed = 1;
          live = handed && int'(`TB_MU_STATE) == 0 && tb_top.dut.u_mu.events_open === 1'b0
              && `TB_MU_BUNCH(1).sat_valid === 1'b0;
        end
        // The parity event raised by an earlier strike, on its way to the error manager
        MU_STRIKE_EVENT_OUTPUT: live = tb_top.dut.err_mu.valid === 1'b1 && tb_top.dut.err_mu.ev.code == EV_PARITY;
        MU_STRIKE_HANDOVER: live = `TB_FILL.done === 1'b1;
        default: live = tb_top.dut.rdo.start === 1'b1 && int'(`TB_MU_STATE) == 0;  // S_IDLE
      endcase
    end
    if (!live) begin
      test_errors++;
      $error("%s never held a value within %0d cycles", target.name(), MU_STRIKE_WAIT);
      return;
    end
    // Registers found at the strike: the FIFO head, the group that adds, the top bit of a selection
    case (target)
      MU_STRIKE_FIFO_HEAD: index = `TB_MU_FRONT(0).u_input.read_ptr;
      MU_STRIKE_ADD_VALID: begin
        int unsigned group = 0;
        while (`TB_MU_INTEG.add_valid[group] !== 1'b1) group++;
        $display("adder input of group %0d struck", group);
        chosen = group;
      end
      // The highest set bit, so that the value falls and its own group ranks above it
      MU_STRIKE_STRAY_SELECT: begin
        int unsigned top = 0;
        for (int i = 0; i < 32; i++) if (`TB_MU_STRAY.selected[0][i]) top = i;
        chosen = top;
      end
      MU_STRIKE_STRAY_COMPARE: begin
        int unsigned group = 0;
        while (`TB_MU_STRAY.clean_q[group] !== 1'b1) group++;
        $display("compare result of group %0d struck", group);
        index = group;
      end
      default: ;
    endcase
    mu_event = {tb_top.dut.err_mu.valid, tb_top.dut.err_mu.ev};
    request_flip(FLIP_UNIT_MU, target, index, chosen, old_value, new_value);
    if (target == MU_STRIKE_EVENT_OUTPUT) begin
      #0.2;
      if ({tb_top.dut.err_mu.valid, tb_top.dut.err_mu.ev} !== mu_event) begin
        test_errors++;
        $error("the voted mu event is %0h after the flip, expected %0h", {tb_top.dut.err_mu.valid, tb_top.dut.err_mu.ev},
               mu_event);
      end
    end

    // The readout must still be ahead, or the strike hit the wrong window
    if (target == MU_STRIKE_FAULT_BEFORE_START) begin
      waited = 0;
      while (tb_top.dut.rdo.start !== 1'b1 && waited < MU_STRIKE_WAIT) begin
        @(negedge clk);
        waited++;
      end
      if (tb_top.dut.u_mu.fault !== 1'b1) begin
        test_errors++;
        $error("the unit had not faulted when the readout started");
      end
    end
`endif
    // A path that no longer names the register can leave it unchanged without a compile error
    if (256'(old_value) === 256'(new_value)) begin
      test_errors++;
      $error("the flip left %s at %0h", target.name(), 256'(old_value));
      return;
    end
    flips_done++;
    done = 1;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s copy %0d, %0h to %0h", cycles, env.crossing, bit_index,
             target.name(), copy, 256'(old_value), 256'(new_value));
  endtask

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_MU) begin
      case (mu_strike_e'(flip_site))
        MU_STRIKE_READ_DATA: `TB_SITE_FLIP(`TB_MU_FRONT(0).read_data[1].hs)
        MU_STRIKE_CHECKED_WORD: begin
          if (flip_site_index == 0) `TB_SITE_FLIP(`TB_MU_FRONT(0).word_in)
          else `TB_SITE_FLIP(`TB_MU_FRONT(1).word_in)
        end
        MU_STRIKE_FIFO_HEAD: `TB_SITE_FLIP(`TB_MU_FRONT(0).u_input.store[flip_site_index])
        MU_STRIKE_BUFFER: `TB_SITE_FLIP(`TB_MU_FRONT(0).buffer[0])
        MU_STRIKE_SELECT_MU: `TB_SITE_FLIP(`TB_MU_FRONT(0).g_lane[1].u_lane.select_mu)
        MU_STRIKE_LANE_OUTPUT: `TB_SITE_FLIP(`TB_MU_FRONT(1).g_lane[2].u_lane.out_result)
        MU_STRIKE_ADD_VALID: `TB_SITE_FLIP(`TB_MU_INTEG.add_valid)
        MU_STRIKE_BUNCH_SUM: `TB_SITE_FLIP(`TB_MU_BUNCH(0).acc_sum)
        MU_STRIKE_CLOSED_SUM: `TB_SITE_FLIP(`TB_MU_BUNCH(1).closed_sum)
        MU_STRIKE_LOAD_TAG: `TB_SITE_FLIP(`TB_MU_LOAD_TAG)
        MU_STRIKE_INT_OUTPUT: `TB_SITE_FLIP(`TB_FILL.int_data)
        MU_STRIKE_STRAY_SELECT: `TB_SITE_FLIP(`TB_MU_STRAY.selected[0])
        MU_STRIKE_STRAY_COMPARE: `TB_SITE_FLIP(`TB_MU_STRAY.below[flip_site_index])
        MU_STRIKE_STRAY_LIMIT: `TB_SITE_FLIP(`TB_MU_STRAY.limit)
        MU_STRIKE_STRAY_BAND: `TB_SITE_FLIP(`TB_MU_STRAY.band_low)
        MU_STRIKE_INTEGRAL_EVENT: `TB_SITE_FLIP_SCALAR(`TB_MU_INTEG.event_valid)
        MU_STRIKE_SATURATION_EVENT, MU_STRIKE_IDLE_EVENT: `TB_SITE_FLIP_SCALAR(`TB_MU_BUNCH(1).sat_valid)
        MU_STRIKE_EVENT_OUTPUT: `TB_SITE_FLIP(`TB_MU_EVENT_COPY)
        MU_STRIKE_HANDOVER: `TB_SITE_FLIP(`TB_MU_HANDOVER_COPY)
        default: `TB_SITE_FLIP(`TB_MU_DRAIN)
      endcase
    end
  end
`endif

  // STRAY SETTINGS
  // Equal groups and one strike to mask or unmask. One group is out of band in the struck nibble only,
  // so its update masks the group and the next record shows whether the update was skipped.
  localparam int MU_STRAY_GROUP = 13;
  localparam real MU_STRAY_SCALE = 0.3;

  function automatic void mu_stray_settings();
    cfg.stray_strikes = 1;
    cfg.stray_min_clean = 8;
    cfg.stray_frac = 8'd64;
    cfg.group_enable = '1;
    for (int g = 0; g < TB_GROUPS; g++) begin
      cfg.group_mask[g] = 16'hF << (4 * (g % 4));
      cfg.gain[g] = 16'h4000;
    end
    for (int p = 0; p < TB_PORTS; p++) cfg.chan_mask[p] = 16'hFFFF;
    cfg.glow_amplitude = 0.0;
    cfg.mu_milli = 200;
  endfunction

  // STRUCK RUN
  // The records are judged as the upset campaign judges them, against the fault-free model. With
  // `stray` set the stray update runs with a strike count of 1, and a strike that skips it must leave
  // the records after it as the model gives them with the update skipped.
  task automatic mu_exposure(mu_strike_e target, int unsigned copy, int unsigned bit_index, int expected_code,
                             string expected_flag, bit stray = 0);
    /*verilator no_inline_task*/
    string units[$] = '{"u_mu"};
    string classes[$] = '{"ff"};
    bit done;
    bit [31:0] count;
    longint deadline;

    short_orbit(80);
    if (stray) begin
      mu_stray_settings();
      $display("%s", cfg.describe());
    end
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

    // Nibble 1 is read out while nibble 2 is counted
    if (stray) begin
      wait_nibbles(1);
      env.digitizer.group_scale[MU_STRAY_GROUP] = MU_STRAY_SCALE;
      wait_nibbles(1);
      env.digitizer.group_scale[MU_STRAY_GROUP] = 1.0;
    end else wait_nibbles(2);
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
    // The event output holds an event only after a fault, so the stray limit is struck first. Its
    // check raises the record's only parity event.
    if (target == MU_STRIKE_EVENT_OUTPUT) begin
      mu_strike(MU_STRIKE_STRAY_LIMIT, 0, MU_LIMIT_BIT, done);
      if (done) mu_strike(target, copy, bit_index, done);
    end else mu_strike(target, copy, bit_index, done);
    if (!done) begin
      upset_active = 0;
      return;
    end

    // The record after the struck one shows the skip count and the state the strike left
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
    if (expected_flag == "exact") begin
      if (strike_outcome != upset.NONE) begin
        test_errors++;
        $error("%s: the struck record is %s, expected exact (%s)", target.name(),
               ulm_upset_check::outcome_name(strike_outcome), strike_why);
      end
    end else if (strike_outcome != upset.FLAGGED) begin
      test_errors++;
      $error("%s: the struck record is %s, expected flagged (%s)", target.name(),
             ulm_upset_check::outcome_name(strike_outcome), strike_why);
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
    if (target == MU_STRIKE_EVENT_OUTPUT) check_event(EV_PARITY, 1, "parity event of the stray check");
    if (stray) mu_stray_skipped(target);
  endtask

  // The modelled update masks the stray group, so only the case with the update skipped can match
  // the records after the struck one
  function automatic void mu_stray_skipped(mu_strike_e target);
    if (stray_cases.size() == 0) begin
      test_errors++;
      $error("%s: no stray case was read from the struck record", target.name());
    end else if (!stray_cases[stray_case].skip) begin
      test_errors++;
      $error("%s: the records after nibble %0d match %s, expected the update skipped", target.name(),
             struck_first, stray_case_text(stray_case));
    end else $display("%s: the records after nibble %0d match %s", target.name(), struck_first,
                      stray_case_text(stray_case));
  endfunction

  // The flag names of a judgement as a comma-separated list
  function automatic string words_of(string text);
    string list = "";
    foreach (text[i]) list = {list, text[i] == " " ? "," : string'(text[i])};
    return list;
  endfunction

  task automatic run_mu_exposure_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "mu_upset_readout_input": mu_exposure(MU_STRIKE_READ_DATA, 0, 6, EV_PARITY, "int_poison");
      "mu_upset_checked_word_check_copy": mu_exposure(MU_STRIKE_CHECKED_WORD, 1, 1, -1, "");
      "mu_upset_input_fifo": mu_exposure(MU_STRIKE_FIFO_HEAD, 0, 22, EV_PARITY, "int_poison");
      "mu_upset_unpack_buffer": mu_exposure(MU_STRIKE_BUFFER, 0, 38, EV_PARITY, "int_poison");
      "mu_upset_gain_select": mu_exposure(MU_STRIKE_SELECT_MU, 0, 10, EV_PARITY, "int_poison");
      "mu_upset_lane_output_check_copy": mu_exposure(MU_STRIKE_LANE_OUTPUT, 1, 20, EV_PARITY, "int_poison");
      "mu_upset_adder_valid": mu_exposure(MU_STRIKE_ADD_VALID, 0, 0, EV_PARITY, "int_poison");
      "mu_upset_bunch_accumulator": mu_exposure(MU_STRIKE_BUNCH_SUM, 0, 9, -1, "untrusted");
      "mu_upset_closed_bunch_check_copy": mu_exposure(MU_STRIKE_CLOSED_SUM, 1, 9, -1, "untrusted");
      "mu_upset_gain_load_tag": mu_exposure(MU_STRIKE_LOAD_TAG, 0, 0, EV_ILLEGAL, "");
      "mu_upset_integral_output": mu_exposure(MU_STRIKE_INT_OUTPUT, 0, 4, EV_ILLEGAL, "");
      "mu_fault_before_claim": mu_exposure(MU_STRIKE_START_FAULT, 0, 0, EV_ILLEGAL, "");
      "mu_fault_before_start": mu_exposure(MU_STRIKE_FAULT_BEFORE_START, 0, 1, EV_ILLEGAL, "dropped");
      "mu_upset_stray_select": mu_exposure(MU_STRIKE_STRAY_SELECT, 0, 0, EV_PARITY, "map_parity", 1);
      "mu_upset_stray_compare": mu_exposure(MU_STRIKE_STRAY_COMPARE, 0, 0, EV_PARITY, "map_parity", 1);
      "mu_upset_stray_limit": mu_exposure(MU_STRIKE_STRAY_LIMIT, 0, MU_LIMIT_BIT, EV_PARITY, "map_parity", 1);
      "mu_upset_stray_band": mu_exposure(MU_STRIKE_STRAY_BAND, 0, 3, EV_PARITY, "map_parity", 1);
      "mu_upset_integral_event": mu_exposure(MU_STRIKE_INTEGRAL_EVENT, 0, 0, EV_PARITY, "map_parity");
      "mu_upset_saturation_event": mu_exposure(MU_STRIKE_SATURATION_EVENT, 0, 0, EV_SATURATED, "map");
      "mu_upset_idle_event": mu_exposure(MU_STRIKE_IDLE_EVENT, 0, 0, -1, "exact");
      "mu_upset_event_output_copy": mu_exposure(MU_STRIKE_EVENT_OUTPUT, 0, MU_EVENT_VALID_BIT, EV_PARITY, "map_parity");
      "mu_upset_handover_copy": mu_exposure(MU_STRIKE_HANDOVER, 0, 0, -1, "exact");
      default: found = 0;
    endcase
  endtask
