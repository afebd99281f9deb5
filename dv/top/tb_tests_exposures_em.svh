  // UPSETS IN THE ERROR MANAGER AND SEQUENCER REGISTERS
  // One bit of a register is flipped while it holds a live value during traffic. A flip in one copy
  // of a triplicated register must leave every record and count exact. A flip in a checked map
  // register must flag the struck nibble's record with the map parity bit, and the next record must
  // be exact.

  // REGISTERS STRUCK
`define TB_EM tb_top.dut.u_err_mgr
`define TB_EM_MAP(t) tb_top.dut.u_err_mgr.g_map[t].u_map
`define TB_SEQ tb_top.dut.u_orbit_seq
`define TB_EM_COPY(register, copy) register.g_copy[copy].u_copy.state

  typedef enum int {
    EM_STRIKE_DECODE,
    EM_STRIKE_MAP_WORD,
    EM_STRIKE_HANDOVER,
    EM_STRIKE_CONTROL,
    EM_STRIKE_COUNTER,
    EM_STRIKE_INCREMENT,
    SEQ_STRIKE_SLOT,
    SEQ_STRIKE_OUTPUT
  } em_strike_e;

  localparam int EM_COUNT_W = 32;
  localparam int EM_INC_W = 4;  // increment width of a block counter, ten sources
  localparam int SEQ_TAG_BIT = 32;  // tag bit 0 of the opening's slot fields
  localparam int SEQ_OUT_TAG_BIT = 64;  // tag bit 0 of the event output register

  // The map whose decode register opens a nibble in this cycle, or -1
  function automatic int em_opening_map();
    int found = -1;
`ifndef ULM_TB_NO_FAULTS
    if (`TB_EM_MAP(0).found_q.open === 1'b1) found = 0;
    if (`TB_EM_MAP(1).found_q.open === 1'b1) found = 1;
    if (`TB_EM_MAP(2).found_q.open === 1'b1) found = 2;
    if (`TB_EM_MAP(3).found_q.open === 1'b1) found = 3;
`endif
    return found;
  endfunction

  // Wait for the register to hold a live value, then flip one bit of it between two edges. The
  // nibble whose record the flip may reach is returned.
  task automatic em_strike(em_strike_e target, int unsigned copy, int unsigned bit_index,
                           output longint struck, output bit done);
    /*verilator no_inline_task*/
    logic [1023:0] old_value = '0;
    logic [1023:0] new_value = '0;
    longint unsigned deadline = cycles + 4 * nibble_cycles();
    bit live = 0;
    int map = -1;
    done = 0;
    struck = env.nibble_number;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
`ifndef ULM_TB_NO_FAULTS
    while (!live && cycles < deadline) begin
      @(negedge clk);
      case (target)
        EM_STRIKE_DECODE, EM_STRIKE_MAP_WORD: begin
          map = em_opening_map();
          live = map >= 0;
        end
        EM_STRIKE_HANDOVER: live = `TB_EM.handover_q.ack === 1'b1;
        EM_STRIKE_CONTROL: live = `TB_EM.map_req_q === 1'b1;
        EM_STRIKE_COUNTER, EM_STRIKE_INCREMENT: live = env.run;
        SEQ_STRIKE_SLOT: live = `TB_SEQ.slot_valid[0] === 1'b1;
        default: live = `TB_SEQ.event_out_q.valid === 1'b1 && `TB_SEQ.event_out_q.ev.code == EV_NIB_OPEN;
      endcase
    end
    if (!live) begin
      test_errors++;
      $error("%s never held a value within %0d cycles", target.name(), 4 * nibble_cycles());
      return;
    end

    // The map word is struck in the cycle after the opening wrote it
    if (target == EM_STRIKE_MAP_WORD) @(negedge clk);

    // The nibble whose record the flip may reach, read before the flip
    case (target)
      EM_STRIKE_DECODE: begin
        case (map)
          0: struck = `TB_EM_MAP(0).found_q.open_nibble;
          1: struck = `TB_EM_MAP(1).found_q.open_nibble;
          2: struck = `TB_EM_MAP(2).found_q.open_nibble;
          default: struck = `TB_EM_MAP(3).found_q.open_nibble;
        endcase
      end
      EM_STRIKE_MAP_WORD: begin
        case (map)
          0: struck = `TB_EM_MAP(0).map_q.nibble;
          1: struck = `TB_EM_MAP(1).map_q.nibble;
          2: struck = `TB_EM_MAP(2).map_q.nibble;
          default: struck = `TB_EM_MAP(3).map_q.nibble;
        endcase
      end
      EM_STRIKE_HANDOVER: struck = `TB_EM.handover_q.map.nibble;
      EM_STRIKE_CONTROL: struck = `TB_EM.handed.nibble;
      EM_STRIKE_COUNTER, EM_STRIKE_INCREMENT: ;
      SEQ_STRIKE_SLOT: struck = `TB_SEQ.slot_store_q.open_a;
      default: struck = `TB_SEQ.event_out_q.ev.a;
    endcase
    request_flip(FLIP_UNIT_EM, target, target inside {EM_STRIKE_DECODE, EM_STRIKE_MAP_WORD} ? map : copy, bit_index,
                 old_value, new_value);
`endif
    // A path that no longer names the register can leave it unchanged without a compile error
    if (old_value === new_value) begin
      test_errors++;
      $error("the flip left %s at %0h", target.name(), old_value);
      return;
    end
    flips_done++;
    done = 1;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s copy %0d, nibble %0d, %0h to %0h", cycles,
             env.crossing, bit_index, target.name(), copy, struck, old_value, new_value);
  endtask

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_EM) begin
      case (em_strike_e'(flip_site))
        EM_STRIKE_DECODE: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_MAP(0).found_q.open_orbit)
            1: `TB_SITE_FLIP(`TB_EM_MAP(1).found_q.open_orbit)
            2: `TB_SITE_FLIP(`TB_EM_MAP(2).found_q.open_orbit)
            default: `TB_SITE_FLIP(`TB_EM_MAP(3).found_q.open_orbit)
          endcase
        end
        EM_STRIKE_MAP_WORD: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_MAP(0).map_q.first_orbit)
            1: `TB_SITE_FLIP(`TB_EM_MAP(1).map_q.first_orbit)
            2: `TB_SITE_FLIP(`TB_EM_MAP(2).map_q.first_orbit)
            default: `TB_SITE_FLIP(`TB_EM_MAP(3).map_q.first_orbit)
          endcase
        end
        EM_STRIKE_HANDOVER: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_handover, 0))
            1: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_handover, 1))
            default: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_handover, 2))
          endcase
        end
        EM_STRIKE_CONTROL: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_control, 0))
            1: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_control, 1))
            default: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_control, 2))
          endcase
        end
        EM_STRIKE_COUNTER: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_block_count, 0))
            1: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_block_count, 1))
            default: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_block_count, 2))
          endcase
        end
        EM_STRIKE_INCREMENT: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_code_inc, 0))
            1: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_code_inc, 1))
            default: `TB_SITE_FLIP(`TB_EM_COPY(`TB_EM.u_code_inc, 2))
          endcase
        end
        SEQ_STRIKE_SLOT: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_COPY(`TB_SEQ.u_slot_store, 0))
            1: `TB_SITE_FLIP(`TB_EM_COPY(`TB_SEQ.u_slot_store, 1))
            default: `TB_SITE_FLIP(`TB_EM_COPY(`TB_SEQ.u_slot_store, 2))
          endcase
        end
        default: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`TB_EM_COPY(`TB_SEQ.u_event_out, 0))
            1: `TB_SITE_FLIP(`TB_EM_COPY(`TB_SEQ.u_event_out, 1))
            default: `TB_SITE_FLIP(`TB_EM_COPY(`TB_SEQ.u_event_out, 2))
          endcase
        end
      endcase
    end
  end
`endif

  // STRUCK RUN
  // The records are judged as the upset campaign judges them, against the fault-free model. With
  // `flagged` clear every record must be exact.
  task automatic em_exposure(em_strike_e target, int unsigned copy, int unsigned bit_index, bit flagged,
                             int silent_code);
    /*verilator no_inline_task*/
    string units[$] = '{"u_err_mgr", "u_orbit_seq"};
    string classes[$] = '{"ff", "tmr"};
    int expected = flagged ? ulm_upset_check::FLAGGED : ulm_upset_check::NONE;
    bit done;
    longint struck;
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

    wait_nibbles(2);
    em_strike(target, copy, bit_index, struck, done);
    if (!done) begin
      upset_active = 0;
      return;
    end
    struck_first = struck;
    struck_last = struck;
    strike_outcome = upset.NONE;
    strike_why = "";
    strike_rule_only = 0;
    strike_raw_moved = 0;
    strike_next_seen = 0;
    strike_marked = 0;
    strike_open = 1;

    // The record after the struck one must come and be exact
    deadline = cycles + 4 * nibble_cycles();
    while (!strike_next_seen && cycles < deadline) @(posedge clk);
    if (!strike_next_seen) strike_note(upset.HANG, "no record after the struck nibble");
    stop_run();
    drain();
    upset_active = 0;
    strike_open = 0;
    env.readout.expected.delete();

    $display("nibble %0d struck: outcome %s (%s)", struck, ulm_upset_check::outcome_name(strike_outcome),
             strike_why);
    if (strike_outcome != expected) begin
      test_errors++;
      $error("%s: the struck record is %s, expected %s (%s)", target.name(),
             ulm_upset_check::outcome_name(strike_outcome), ulm_upset_check::outcome_name(expected), strike_why);
    end else if (flagged && !has_word(words_of(strike_why), "map_parity")) begin
      test_errors++;
      $error("%s: the struck record shows '%s', expected map_parity", target.name(), strike_why);
    end
    check_event(EV_PARITY, flagged ? 1 : 0, "map parity events");
    if (silent_code >= 0) check_event(silent_code, 0, "no count from the struck copy");
  endtask

  // READ-BACK DATA
  // One copy of the read data, the shifter or the line output is flipped while a read of the
  // identifier is on its way out. The read-back must still give the identifier.
`define TB_CMD tb_top.dut.u_cmd_rx

  typedef enum int {
    CMD_STRIKE_HOLD,
    CMD_STRIKE_SHIFT,
    CMD_STRIKE_OUT
  } cmd_strike_e;

  localparam int CMD_OUT_BIT = 1;  // {hold, shift, out, oe}
  localparam int CMD_SHIFT_LSB = 2;
  localparam int CMD_HOLD_LSB = 36;
  localparam int CMD_SHIFT_AHEAD = 30;  // shifter bit struck, a few crossings before it leaves

  task automatic cmd_strike(cmd_strike_e target, int unsigned copy, int unsigned bit_index, output bit done);
    /*verilator no_inline_task*/
    logic [1023:0] old_value = '0;
    logic [1023:0] new_value = '0;
    longint unsigned deadline = cycles + 200 * TB_CYCLES_PER_XING;
    bit live = 0;
    done = 0;
`ifndef ULM_TB_NO_FAULTS
    while (!live && cycles < deadline) begin
      @(negedge clk);
      case (target)
        CMD_STRIKE_HOLD: live = `TB_CMD.rdbk_q.armed === 1'b1 && `TB_CMD.rdbk_q.data_wait === 1'b0;
        CMD_STRIKE_SHIFT: live = `TB_CMD.rdbk_q.bits_left == CMD_SHIFT_AHEAD;
        default: live = `TB_CMD.rdbk_data_q.oe === 1'b1 && `TB_CMD.rdbk_q.bits_left == 20;
      endcase
    end
    if (!live) begin
      test_errors++;
      $error("%s never held a value", target.name());
      return;
    end
    request_flip(FLIP_UNIT_CMD, target, copy, bit_index, old_value, new_value);
`endif
    if (old_value === new_value) begin
      test_errors++;
      $error("the flip left %s at %0h", target.name(), old_value);
      return;
    end
    flips_done++;
    done = 1;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s copy %0d", cycles, env.crossing, bit_index,
             target.name(), copy);
  endtask

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_CMD) begin
      case (flip_site_index)
        0: `TB_SITE_FLIP(`TB_EM_COPY(`TB_CMD.u_rdbk_data, 0))
        1: `TB_SITE_FLIP(`TB_EM_COPY(`TB_CMD.u_rdbk_data, 1))
        default: `TB_SITE_FLIP(`TB_EM_COPY(`TB_CMD.u_rdbk_data, 2))
      endcase
    end
  end
`endif

  task automatic cmd_readback_exposure(cmd_strike_e target, int unsigned copy, int unsigned bit_index);
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit done;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    short_orbit(80);
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    fork
      read_reg(REG_ID, value);
      cmd_strike(target, copy, bit_index, done);
    join
    if (value != ID_VALUE) begin
      test_errors++;
      $error("%s: identifier read back as %08h, expected %08h", target.name(), value, ID_VALUE);
    end else $display("%s: identifier read back as %08h", target.name(), value);
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(2);
  endtask

  task automatic run_em_exposure_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "em_upset_decode_register": em_exposure(EM_STRIKE_DECODE, 0, 3, 1, -1);
      "em_upset_map_word_after_update": em_exposure(EM_STRIKE_MAP_WORD, 0, 3, 1, -1);
      "em_upset_map_output": em_exposure(EM_STRIKE_HANDOVER, 0, 290, 0, -1);
      "em_upset_map_request_tag": em_exposure(EM_STRIKE_CONTROL, 1, 0, 0, -1);
      "em_upset_block_counter":
      em_exposure(EM_STRIKE_COUNTER, 2, EM_COUNT_W * EV_PORT_PARITY + 4, 0, EV_PORT_PARITY);
      "em_upset_counter_increment":
      em_exposure(EM_STRIKE_INCREMENT, 0, EM_INC_W * EV_PORT_TAG, 0, EV_PORT_TAG);
      "seq_upset_event_slot": em_exposure(SEQ_STRIKE_SLOT, 0, SEQ_TAG_BIT, 0, -1);
      "seq_upset_event_output": em_exposure(SEQ_STRIKE_OUTPUT, 1, SEQ_OUT_TAG_BIT, 0, -1);
      "cmd_upset_read_data": cmd_readback_exposure(CMD_STRIKE_HOLD, 0, CMD_HOLD_LSB + 4);
      "cmd_upset_readback_shifter":
      cmd_readback_exposure(CMD_STRIKE_SHIFT, 1, CMD_SHIFT_LSB + CMD_SHIFT_AHEAD);
      "cmd_upset_readback_output": cmd_readback_exposure(CMD_STRIKE_OUT, 2, CMD_OUT_BIT);
      default: found = 0;
    endcase
  endtask
