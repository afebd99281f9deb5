  // AFTERGLOW UNIT UPSET TESTS
  // One bit of an afterglow register is flipped while it holds a value of a correction job. The
  // struck nibble's record must be exact or flagged with ag_parity, and the next record exact.

  // REGISTERS STRUCK
`define TB_AG tb_top.dut.u_afterglow
`define TB_AG_GUARD tb_top.dut.u_afterglow.u_guard
`define TB_AG_LANE(lane) tb_top.dut.u_afterglow.g_series[0].u_datapath.g_lane[lane].u_lane
`define TB_AG_COPY(register, copy) register.g_copy[copy].u_copy.state

  typedef enum int {
    AG_STRIKE_PEDESTAL_ADD,
    AG_STRIKE_PEDESTAL_VALUE,
    AG_STRIKE_PEDESTAL_COPY_VALUE,
    AG_STRIKE_SLOT_DATA,
    AG_STRIKE_SLOT_ADDRESS,
    AG_STRIKE_SLOT_CONTROL,
    AG_STRIKE_ELAPSED,
    AG_STRIKE_BOUND,
    AG_STRIKE_PASS_CYCLES,
    AG_STRIKE_TIMEOUT_FLAG,
    AG_STRIKE_COEF_OPERAND,
    AG_STRIKE_TAP_OPERAND,
    AG_STRIKE_NEWEST_HISTORY,
    AG_STRIKE_PARITY_PENDING,
    AG_STRIKE_LANE_RESIDUE,
    AG_STRIKE_EVENT_OUTPUT
  } ag_strike_e;

  typedef enum int {
    AG_EXPECT_EXACT,
    AG_EXPECT_PARITY
  } ag_expect_e;

  localparam int AG_STRIKE_WAIT = 40_000;  // cycles to find the register holding a value
  localparam int AG_STRIKE_LANE = 2;
  localparam int AG_SLOT_WORD_WFLAG = 0;  // bit of the flag in a copy of the slot word
  localparam int AG_SLOT_WORD_ADDR = 1 + 32;  // lowest address bit in a copy of the slot word

  // Set bit of the pass length whose loss gives a bound below the elapsed count, or -1
  function automatic int ag_pass_bit();
`ifndef ULM_TB_NO_FAULTS
    longint pass_cycles = longint'(`TB_AG_GUARD.pass_cycles_q);
    longint bound = longint'(`TB_AG_GUARD.bound_q);
    longint elapsed = longint'(`TB_AG_GUARD.elapsed);
    longint passes;
    if (pass_cycles == 0) return -1;
    passes = (bound - 2048) / pass_cycles;
    for (int i = 20; i >= 0; i--) begin
      if (pass_cycles[i] && passes * (pass_cycles - (longint'(1) << i)) + 2048 + 2 < elapsed) return i;
    end
`endif
    return -1;
  endfunction

  // Highest set bit of the bound whose loss gives a bound below the elapsed count, or -1
  function automatic int ag_bound_bit();
`ifndef ULM_TB_NO_FAULTS
    longint bound = longint'(`TB_AG_GUARD.bound_q);
    longint elapsed = longint'(`TB_AG_GUARD.elapsed);
    for (int i = 20; i >= 0; i--) begin
      if (bound[i] && bound - (longint'(1) << i) + 2 < elapsed) return i;
    end
`endif
    return -1;
  endfunction

  // Wait for the register to hold a live value of the job, then flip one bit of it between two edges
  task automatic ag_strike(ag_strike_e target, int unsigned bit_index, output bit done);
    /*verilator no_inline_task*/
    logic [1023:0] old_value = '0;
    logic [1023:0] new_value = '0;
    int unsigned waited = 0;
    int chosen = -1;
    bit live = 0;
    logic [$bits(ulm_pkg::ulm_event_t):0] ag_event;
    done = 0;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
`ifndef ULM_TB_NO_FAULTS
    while (!live && waited < AG_STRIKE_WAIT) begin
      @(negedge clk);
      waited++;
      case (target)
        AG_STRIKE_PEDESTAL_ADD, AG_STRIKE_PEDESTAL_VALUE: live = `TB_AG.pedestal_add_q === 1'b1;
        AG_STRIKE_PEDESTAL_COPY_VALUE: live = `TB_AG.u_pedestal_copy.add_q === 1'b1;
        AG_STRIKE_SLOT_DATA, AG_STRIKE_SLOT_ADDRESS, AG_STRIKE_SLOT_CONTROL:
        live = tb_top.dut.slot_ag.req === 1'b1 && tb_top.dut.slot_ag.we === 1'b1;
        AG_STRIKE_ELAPSED: live = `TB_AG.state_q == 4'b0101 && `TB_AG_GUARD.elapsed > 200;  // AG_RUN
        AG_STRIKE_BOUND: begin
          chosen = ag_bound_bit();
          live = `TB_AG.active === 1'b1 && chosen >= 0;
        end
        AG_STRIKE_PASS_CYCLES: begin
          chosen = ag_pass_bit();
          live = `TB_AG.active === 1'b1 && chosen >= 0;
        end
        AG_STRIKE_TIMEOUT_FLAG, AG_STRIKE_PARITY_PENDING:
        live = `TB_AG.state_q == 4'b0101 && `TB_AG.bunch_q > 20;
        AG_STRIKE_LANE_RESIDUE:
        live = `TB_AG.state_q == 4'b0101 && `TB_AG_LANE(AG_STRIKE_LANE).acc_en_q === 1'b1 &&
               `TB_AG_LANE(AG_STRIKE_LANE).acc_first_q === 1'b0;
        // The other operand is a nonzero multiple of 3, which the residue check cannot see through
        AG_STRIKE_COEF_OPERAND:
        live = `TB_AG.state_q == 4'b0101 && `TB_AG.last_pass_q === 1'b1 &&
               `TB_AG.g_series[0].u_datapath.operand_q.valid === 1'b1 &&
               `TB_AG_LANE(AG_STRIKE_LANE).y_q != 0 && `TB_AG_LANE(AG_STRIKE_LANE).y_q % 3 == 0;
        AG_STRIKE_TAP_OPERAND:
        live = `TB_AG.state_q == 4'b0101 && `TB_AG.last_pass_q === 1'b1 &&
               `TB_AG.g_series[0].u_datapath.operand_q.valid === 1'b1 &&
               `TB_AG_LANE(AG_STRIKE_LANE).coef_q != 0 && `TB_AG_LANE(AG_STRIKE_LANE).coef_q % 3 == 0;
        AG_STRIKE_NEWEST_HISTORY:
        live = `TB_AG.result_write === 1'b1 && 32'(`TB_AG.result_bunch_q) == 32'(`TB_AG.len_q) - 1;
        // The parity event raised by an earlier strike of the job, on its way to the error manager
        default: live = tb_top.dut.err_ag.valid === 1'b1 && tb_top.dut.err_ag.ev.code == EV_PARITY;
      endcase
    end
    if (!live) begin
      test_errors++;
      $error("%s never held a value within %0d cycles", target.name(), AG_STRIKE_WAIT);
      return;
    end
    if (target == AG_STRIKE_EVENT_OUTPUT) begin
      ag_event = {tb_top.dut.err_ag.valid, tb_top.dut.err_ag.ev};
      $display("event on the output: %0h, tag %0d", ag_event, tb_top.dut.err_ag.ev.tag);
    end
    request_flip(FLIP_UNIT_AG, target, 0, chosen >= 0 ? chosen : int'(bit_index), old_value, new_value);
    if (target == AG_STRIKE_EVENT_OUTPUT) begin
      #0.2;
      if ({tb_top.dut.err_ag.valid, tb_top.dut.err_ag.ev} !== ag_event) begin
        test_errors++;
        $error("the voted afterglow event is %0h after the flip, expected %0h",
               {tb_top.dut.err_ag.valid, tb_top.dut.err_ag.ev}, ag_event);
      end
    end
`endif
    // A path that no longer names the register can leave it unchanged without a compile error
    if (64'(old_value) === 64'(new_value)) begin
      test_errors++;
      $error("the flip left %s at %0h", target.name(), 64'(old_value));
      return;
    end
    flips_done++;
    done = 1;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s, %0h to %0h", cycles, env.crossing,
             chosen >= 0 ? chosen : int'(bit_index), target.name(), 64'(old_value), 64'(new_value));
  endtask

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_AG) begin
      case (ag_strike_e'(flip_site))
        AG_STRIKE_PEDESTAL_ADD: `TB_SITE_FLIP_SCALAR(`TB_AG.pedestal_add_q)
        AG_STRIKE_PEDESTAL_VALUE: `TB_SITE_FLIP(`TB_AG.pedestal_value_q)
        AG_STRIKE_PEDESTAL_COPY_VALUE: `TB_SITE_FLIP(`TB_AG.u_pedestal_copy.value_q)
        AG_STRIKE_SLOT_DATA: `TB_SITE_FLIP_BIT(`TB_AG_COPY(`TB_AG.u_slot_word, 0), 1 + flip_site_bit)
        AG_STRIKE_SLOT_ADDRESS: begin
          `TB_SITE_FLIP_BIT(`TB_AG_COPY(`TB_AG.u_slot_word, 1), AG_SLOT_WORD_ADDR + flip_site_bit)
        end
        AG_STRIKE_SLOT_CONTROL: `TB_SITE_FLIP(`TB_AG_COPY(`TB_AG.u_slot_control, 2))
        AG_STRIKE_ELAPSED: `TB_SITE_FLIP(`TB_AG_COPY(`TB_AG_GUARD.u_elapsed, 1))
        AG_STRIKE_BOUND: `TB_SITE_FLIP(`TB_AG_GUARD.bound_q)
        AG_STRIKE_PASS_CYCLES: `TB_SITE_FLIP(`TB_AG_GUARD.pass_cycles_q)
        AG_STRIKE_TIMEOUT_FLAG: `TB_SITE_FLIP_BIT(`TB_AG_COPY(`TB_AG.u_timeout, 0), 0)
        AG_STRIKE_COEF_OPERAND: `TB_SITE_FLIP(`TB_AG_LANE(AG_STRIKE_LANE).coef_q)
        AG_STRIKE_TAP_OPERAND: `TB_SITE_FLIP(`TB_AG_LANE(AG_STRIKE_LANE).y_q)
        AG_STRIKE_NEWEST_HISTORY: `TB_SITE_FLIP(`TB_AG.g_series[0].u_datapath.hist_q[0])
        AG_STRIKE_PARITY_PENDING: `TB_SITE_FLIP(`TB_AG_COPY(`TB_AG_GUARD.u_parity, 1))
        AG_STRIKE_LANE_RESIDUE: `TB_SITE_FLIP(`TB_AG_LANE(AG_STRIKE_LANE).acc_residue)
        default: begin
          `TB_SITE_FLIP_BIT(`TB_AG_COPY(`TB_AG_GUARD.u_event, 2), $bits(`TB_AG_GUARD.event_q) - 1 - flip_site_bit)
        end
      endcase
    end
  end
`endif

  // STRUCK RUN
  // The records are judged against the fault-free model, as in the upset campaign. The struck nibble
  // is the one whose correction runs at the strike.
  task automatic ag_exposure(ag_strike_e target, int unsigned bit_index, int unsigned afterglow_k,
                             ag_expect_e expected);
    /*verilator no_inline_task*/
    string units[$] = '{"u_afterglow"};
    string classes[$] = '{"ff"};
    bit done;
    longint deadline;

    short_orbit(80);
    cfg.afterglow_k = afterglow_k;
    for (int k = 1; k <= 128; k++) begin
      cfg.h[k] = k <= int'(afterglow_k) ? 16'($urandom_range(1, 3000) >> (k > 4 ? 3 : 0)) : 16'(0);
    end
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

    wait_nibbles(2);
    struck_first = env.last_finished.number;
    do @(posedge clk); while (`ULM_JOB.start !== 1'b1);
    if (env.last_finished.number != struck_first) begin
      test_errors++;
      $error("nibble %0d finished before the correction of nibble %0d started",
             env.last_finished.number, struck_first);
    end
    struck_last = struck_first;
    strike_outcome = upset.NONE;
    strike_why = "";
    strike_rule_only = 0;
    strike_raw_moved = 0;
    strike_next_seen = 0;
    strike_marked = 0;
    strike_open = 1;
    pause_processing_checkers();
    // The event output holds an event only after a fault, so the job's pedestal add flag is struck first
    if (target == AG_STRIKE_EVENT_OUTPUT) begin
      ag_strike(AG_STRIKE_PEDESTAL_ADD, 0, done);
      if (done) ag_strike(target, bit_index, done);
    end else ag_strike(target, bit_index, done);
    if (!done) begin
      upset_active = 0;
      return;
    end

    // The record after the struck one shows the state the strike left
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
    if (expected == AG_EXPECT_EXACT && strike_outcome != upset.NONE) begin
      test_errors++;
      $error("%s: the struck record is %s, expected exact (%s)", target.name(),
             ulm_upset_check::outcome_name(strike_outcome), strike_why);
    end
    if (expected == AG_EXPECT_PARITY) begin
      if (strike_outcome != upset.FLAGGED) begin
        test_errors++;
        $error("%s: the struck record is %s, expected flagged (%s)", target.name(),
               ulm_upset_check::outcome_name(strike_outcome), strike_why);
      end else if (!has_word(words_of(strike_why), "ag_parity")) begin
        test_errors++;
        $error("%s: the struck record shows '%s', expected ag_parity", target.name(), strike_why);
      end
    end
    if (target == AG_STRIKE_EVENT_OUTPUT) check_event(EV_PARITY, 1, "parity event of the job");
  endtask

  task automatic run_ag_exposure_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "ag_upset_pedestal_add": ag_exposure(AG_STRIKE_PEDESTAL_ADD, 0, 16, AG_EXPECT_PARITY);
      "ag_upset_pedestal_value": ag_exposure(AG_STRIKE_PEDESTAL_VALUE, 5, 16, AG_EXPECT_PARITY);
      "ag_upset_pedestal_copy_value": ag_exposure(AG_STRIKE_PEDESTAL_COPY_VALUE, 9, 16, AG_EXPECT_PARITY);
      "ag_upset_slot_data": ag_exposure(AG_STRIKE_SLOT_DATA, 20, 16, AG_EXPECT_EXACT);
      "ag_upset_slot_address": ag_exposure(AG_STRIKE_SLOT_ADDRESS, 2, 16, AG_EXPECT_EXACT);
      "ag_upset_slot_control": ag_exposure(AG_STRIKE_SLOT_CONTROL, 0, 16, AG_EXPECT_EXACT);
      "ag_upset_progress_counter": ag_exposure(AG_STRIKE_ELAPSED, 18, 16, AG_EXPECT_EXACT);
      "ag_upset_progress_bound": ag_exposure(AG_STRIKE_BOUND, 0, 16, AG_EXPECT_EXACT);
      "ag_upset_cycles_per_pass": ag_exposure(AG_STRIKE_PASS_CYCLES, 0, 64, AG_EXPECT_EXACT);
      "ag_upset_timeout_flag": ag_exposure(AG_STRIKE_TIMEOUT_FLAG, 0, 16, AG_EXPECT_EXACT);
      "ag_upset_coefficient_operand": ag_exposure(AG_STRIKE_COEF_OPERAND, 15, 16, AG_EXPECT_PARITY);
      "ag_upset_tap_operand": ag_exposure(AG_STRIKE_TAP_OPERAND, 17, 16, AG_EXPECT_PARITY);
      "ag_upset_newest_history": ag_exposure(AG_STRIKE_NEWEST_HISTORY, 14, 16, AG_EXPECT_PARITY);
      "ag_upset_parity_pending": ag_exposure(AG_STRIKE_PARITY_PENDING, 16, 16, AG_EXPECT_EXACT);
      "ag_upset_lane_residue": ag_exposure(AG_STRIKE_LANE_RESIDUE, 0, 16, AG_EXPECT_PARITY);
      "ag_upset_event_output": ag_exposure(AG_STRIKE_EVENT_OUTPUT, 0, 16, AG_EXPECT_PARITY);
      default: found = 0;
    endcase
  endtask
