  // ACCUMULATION PATH CHECKS
  // One bit of a register between the delay line and the histogram write is flipped for one crossing.
  // The struck nibble's record must show a port parity error of that crossing or a histogram word
  // error, and the next nibble must be exact.

`define ULM_ACC_PDAT tb_top.dut.pdat
`define ULM_ACC_GRP tb_top.dut.grp
`define ULM_ACC_PHASE tb_top.dut.ctx_bus.phase
`define ULM_ACC_REDUCE tb_top.dut.u_group_reduce
`define ULM_ACC_HIST tb_top.dut.u_hist_acc
`define ULM_ACC_BANK(bank) tb_top.dut.u_hist_acc.g_bank[bank].u_bank

  localparam int EXPOSURE_PORT = 5;
  localparam int EXPOSURE_DELAY = 3;
  localparam int EXPOSURE_ORBIT = MID_ORBIT;
  localparam int EXPOSURE_BUNCH = 30;
  localparam int EXPOSURE_AHEAD = 2;  // crossings from the planning point to the struck crossing
  localparam int ACT_BUNCH_BIT = 18;  // bunch bit 3 in a copy of the active stage's control

  // COMMON STEPS
  // The struck port has a delay line, so that its data for the struck crossing is already in the
  // model's ring when the strike is planned.
  task automatic exposure_run_start();
    /*verilator no_inline_task*/
    short_orbit(80);
    cfg.port_delay[EXPOSURE_PORT] = 6'(EXPOSURE_DELAY);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
  endtask

  task automatic exposure_run_end();
    /*verilator no_inline_task*/
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
  endtask

  // The crossing EXPOSURE_AHEAD crossings on, of the current nibble, and its bunch
  task automatic plan_strike(int unsigned orbit_index, output longint crossing, output int unsigned bunch,
                             output ulm_nibble struck);
    /*verilator no_inline_task*/
    wait_position(orbit_index, EXPOSURE_BUNCH);
    crossing = env.crossing + EXPOSURE_AHEAD;
    bunch = EXPOSURE_BUNCH + EXPOSURE_AHEAD;
    struck = env.current;
  endtask

  // The model takes the crossing as a parity error of the port
  function automatic void expect_port_error(int unsigned port, longint crossing);
    env.digitizer.flip_stored(port, crossing, crossing, 0);
    env.coverage.sample_fault(0, 1);
  endfunction

  // The word reads as uncorrectable at the readout in the last orbit, and is poisoned by the next
  // update otherwise
  function automatic void expect_word_error(ulm_nibble struck, int unsigned bunch, int unsigned port,
                                            bit last_orbit);
    if (last_orbit) struck.uncorrectable(bunch, port);
    else begin
      struck.status[bunch*TB_PORTS+port] = ECC_POISON;
      if (struck.hist_dbe == 0) struck.hist_first = {1'b1, 15'b0, 3'(port), 1'b0, 12'(bunch)};
      struck.hist_dbe++;
    end
  endfunction

  function automatic void report_flip(string what, logic [63:0] old_value, logic [63:0] new_value);
    flips_done++;
    if (old_value === new_value) begin
      test_errors++;
      $error("the flip left %s at %0h: check its path", what, old_value);
    end
    $display("cycle %0d crossing %0d: flipped %s, %0h to %0h", cycles, env.crossing, what, old_value,
             new_value);
  endfunction

  typedef enum int {
    ACC_SITE_PORT_WORD,
    ACC_SITE_PORT_PARITY,
    ACC_SITE_EDGE_TERM,
    ACC_SITE_HELD_BIN,
    ACC_SITE_ACTIVE_COUNT,
    ACC_SITE_COUNT_CHECK,
    ACC_SITE_OLD_WORD,
    ACC_SITE_ACTIVE_CONTROL,
    ACC_SITE_PORT_CONTEXT,
    ACC_SITE_REDUCER_CONTEXT,
    ACC_SITE_REDUCER_PORT_FLAG,
    ACC_SITE_NIBBLE_FLAGS,
    ACC_SITE_READOUT_HEADER,
    ACC_SITE_DOUBLE_ERROR,
    ACC_SITE_PORT_EVENT,
    ACC_SITE_BANK_EVENT,
    ACC_SITE_ACC_EVENT,
    ACC_SITE_BANK_READ_ROW,
    ACC_SITE_PARTIAL_BIN,
    ACC_SITE_PARTIAL_OOT
  } acc_site_e;

  // The index is the bank where the site has one copy a bank
  task automatic acc_flip(acc_site_e site, int unsigned index, int unsigned bit_index, string what);
    /*verilator no_inline_task*/
    logic [1023:0] old_value;
    logic [1023:0] new_value;
    request_flip(FLIP_UNIT_ACC, site, index, bit_index, old_value, new_value);
    report_flip(what, 64'(old_value), 64'(new_value));
  endtask

  task automatic wait_port_data(int unsigned bunch);
    /*verilator no_inline_task*/
    do @(negedge clk); while (!(`ULM_ACC_PDAT.valid === 1'b1 && `ULM_ACC_PDAT.ctx.bunch == bunch));
  endtask

  // Negedge of a cycle in which the active stage holds the crossing of the bunch
  task automatic wait_active(int unsigned bunch, int phase);
    /*verilator no_inline_task*/
    do @(negedge clk);
    while (!(`ULM_ACC_HIST.act.valid === 1'b1 && `ULM_ACC_HIST.act.bunch == bunch &&
             (phase < 0 || `ULM_ACC_PHASE == phase)));
  endtask

  task automatic require_faults(output bit missing);
    /*verilator no_inline_task*/
    missing = !faults_compiled();
    if (missing) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
    end
  endtask

  // PORT WORD AT THE REDUCER INPUT
  task automatic acc_flip_port_word();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    expect_port_error(EXPOSURE_PORT, crossing);
    wait_port_data(bunch);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_PORT_WORD, 0, 8 * 6 + 2, "port word, channel 6 bin 2");
`endif
    exposure_run_end();
    check_event(EV_PORT_PARITY, 1, "port parity events");
    check_event(EV_HIST_DBE, 0, "no histogram word error");
  endtask

  // The parity bit itself
  task automatic acc_flip_port_parity_bit();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    expect_port_error(EXPOSURE_PORT, crossing);
    wait_port_data(bunch);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_PORT_PARITY, 0, EXPOSURE_PORT, "port word parity bit");
`endif
    exposure_run_end();
    check_event(EV_PORT_PARITY, 1, "port parity events");
  endtask

  // LEADING-EDGE TERMS
  task automatic acc_flip_edge_term();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    expect_port_error(EXPOSURE_PORT, crossing);
    do @(negedge clk);
    while (!(`ULM_ACC_REDUCE.edge_valid === 1'b1 && `ULM_ACC_REDUCE.edge_ctx.bunch == bunch));
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_EDGE_TERM, 0, 9, "edge term of channel 9");
`endif
    exposure_run_end();
    check_event(EV_PORT_PARITY, 1, "port parity events");
  endtask

  // Bin 7 held from the crossing before the struck one
  task automatic acc_flip_held_bin();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    expect_port_error(EXPOSURE_PORT, crossing);
    wait_port_data(bunch - 1);
    @(negedge clk);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_HELD_BIN, 0, 4, "held bin 7 of channel 4");
`endif
    exposure_run_end();
    check_event(EV_PORT_PARITY, 1, "port parity events");
  endtask

  // GROUP COUNTS
  // Bit 3 of a count moves the hit sum by 8, the case the upset campaign found.
  task automatic acc_flip_active_count();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    wait_active(bunch, 0);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_ACTIVE_COUNT, 0, 3, "active count of group 1");
`endif
    expect_word_error(struck, bunch, EXPOSURE_PORT, 0);
    exposure_run_end();
    check_event(EV_HIST_DBE, 1, "histogram word errors");
    check_event(EV_HIST_POISON, 1, "poisoned by the next update");
    check_event(EV_PORT_PARITY, 0, "no port parity event");
  endtask

  // The count's parity bit at the reducer output
  task automatic acc_flip_count_check_bit();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    do @(negedge clk); while (!(`ULM_ACC_GRP.valid === 1'b1 && `ULM_ACC_GRP.ctx.bunch == bunch));
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_COUNT_CHECK, 0, 4 * EXPOSURE_PORT + 2, "count parity bit of group 2");
`endif
    expect_word_error(struck, bunch, EXPOSURE_PORT, 0);
    exposure_run_end();
    check_event(EV_HIST_DBE, 1, "histogram word errors");
    check_event(EV_HIST_POISON, 1, "poisoned by the next update");
  endtask

  // DECODED OLD WORD
  // Struck in the add cycle of the last orbit, so the readout finds the word uncorrectable.
  task automatic acc_flip_old_word();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    int unsigned bank = EXPOSURE_PORT / 2;
    int add_phase = 2 * int'(bank) + 2 + EXPOSURE_PORT % 2;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike((1 << cfg.nibble_size) - 1, crossing, bunch, struck);
    wait_active(bunch, add_phase);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_OLD_WORD, bank, 3, "old word, hit sum of group 2");
`endif
    expect_word_error(struck, bunch, EXPOSURE_PORT, 1);
    exposure_run_end();
    check_event(EV_HIST_DBE, 1, "histogram word errors");
    check_event(EV_HIST_POISON, 0, "no poison");
  endtask

  // ACTIVE STAGE CONTROL
  // One copy of the triplicated control is outvoted, and the record is exact.
  task automatic acc_flip_active_control();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    logic [ulm_pkg::BUNCH_W-1:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    wait_active(bunch, 0);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_ACTIVE_CONTROL, 0, ACT_BUNCH_BIT, "bunch bit 3 of one control copy");
    voted = `ULM_ACC_HIST.act.bunch;
    if (voted != bunch) begin
      test_errors++;
      $error("the voted bunch of the active stage is %0d after the flip, expected %0d", voted, bunch);
    end
`endif
    exposure_run_end();
    check_event(EV_HIST_DBE, 0, "no histogram word error");
    check_event(EV_HIST_SBE, 0, "no corrected word");
    check_event(EV_PORT_PARITY, 0, "no port parity event");
  endtask

  // CARRIED CONTEXT AND FLAGS
  // One copy of a triplicated register is struck where a flip of the single register used to move
  // the crossing or its flags. The voted value must stay, and every record must be exact.
  localparam int CTX_BUNCH_BIT = 38;  // bunch bit 0 of a context copy, above orbit, tag and flags
  localparam int CTX_RESTART_BIT = 3;
  localparam int REDUCE_CTX_BIT = ulm_pkg::NUM_PORTS;  // the reducer's copy puts port flags below
  localparam int HISTORY_FLAG_BIT = 2;  // above the restart history bits
  localparam int HEADER_TAG_BIT = 9;  // above the port flags and all-invalid bit

  function automatic void check_voted(string what, logic [63:0] expected, logic [63:0] after);
    if (expected !== after) begin
      test_errors++;
      $error("the voted %s is %0h after the flip, expected %0h", what, after, expected);
    end
  endfunction

  // The port receiver's output context: the restart bit of one copy, which would have made a normal
  // crossing a restart
  task automatic acc_flip_port_context();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    wait_port_data(bunch);
`ifndef ULM_TB_NO_FAULTS
    voted = 64'(`ULM_ACC_PDAT.ctx);
    acc_flip(ACC_SITE_PORT_CONTEXT, 0, CTX_RESTART_BIT, "restart bit of one copy of the port context");
    #0.2;
    check_voted("port context", voted, 64'(`ULM_ACC_PDAT.ctx));
`endif
    exposure_run_end();
    check_event(EV_HIST_DBE, 0, "no histogram word error");
    check_event(EV_PORT_PARITY, 0, "no port parity event");
  endtask

  // The reducer's output context: bunch bit 3 of one copy, which would have sent the counts to
  // another word
  task automatic acc_flip_reducer_context();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    do @(negedge clk); while (!(`ULM_ACC_GRP.valid === 1'b1 && `ULM_ACC_GRP.ctx.bunch == bunch));
`ifndef ULM_TB_NO_FAULTS
    voted = 64'(`ULM_ACC_GRP.ctx);
    acc_flip(ACC_SITE_REDUCER_CONTEXT, 0, REDUCE_CTX_BIT + CTX_BUNCH_BIT + 3,
             "bunch bit 3 of one copy of the reducer context");
    #0.2;
    check_voted("reducer context", voted, 64'(`ULM_ACC_GRP.ctx));
`endif
    exposure_run_end();
    check_event(EV_HIST_DBE, 0, "no histogram word error");
    check_event(EV_HIST_SBE, 0, "no corrected word");
  endtask

  // The reducer's port error flags: one copy marks a healthy port in error
  task automatic acc_flip_reducer_port_flag();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    do @(negedge clk); while (!(`ULM_ACC_GRP.valid === 1'b1 && `ULM_ACC_GRP.ctx.bunch == bunch));
`ifndef ULM_TB_NO_FAULTS
    voted = 64'(`ULM_ACC_GRP.port_err);
    acc_flip(ACC_SITE_REDUCER_PORT_FLAG, 0, EXPOSURE_PORT, "port error flag of one copy of the reducer output");
    #0.2;
    check_voted("port error flags", voted, 64'(`ULM_ACC_GRP.port_err));
`endif
    exposure_run_end();
    check_event(EV_PORT_PARITY, 0, "no port parity event");
  endtask

  // AUXILIARY PORT COUNTS
  // A per-port count of the reducer is struck in the cycle in which its sum is formed. A count that
  // enters the sum must flag the bunch's auxiliary word, so that the next read poisons it, and a count
  // that LE_SCAN_PORTS or a port error leaves out must change nothing. The rows run in scan mode at
  // n = 4 to stay short.
  localparam int AUX_STRIKE_BIN = 3;
  localparam int AUX_STRIKE_COUNT_BIT = 1;
  localparam int AUX_STRIKE_FIRST_ORBIT = 5;
  localparam int AUX_STRIKE_SECOND_ORBIT = 7;
  localparam int AUX_STRIKE_BUNCH = 32;
  localparam int AUX_STRIKE_AHEAD = 10;  // past the struck port's delay, for a planted parity error

  task automatic aux_exposure_run_start(bit [7:0] scan_ports);
    /*verilator no_inline_task*/
    scan_settings(80, 4, 4);
    cfg.sec_aux = 1;
    cfg.drift_edges = 1;
    cfg.le_scan_ports = scan_ports;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.oot_first[p] = 3'd4;
      cfg.oot_last[p] = 3'd7;
    end
    set_pair(0, 4 * EXPOSURE_PORT, 4 * EXPOSURE_PORT + 1);
    set_pair(1, 4 * EXPOSURE_PORT + 2, 9);
    set_pair(2, 5, 18);
    set_pair(3, 30, 30);
    cfg.port_delay[EXPOSURE_PORT] = 6'(EXPOSURE_DELAY);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
  endtask

  task automatic aux_exposure_run_end();
    /*verilator no_inline_task*/
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(3);
  endtask

  // The struck crossing of the current nibble, with a parity error of the struck port when asked
  task automatic plan_aux_strike(int unsigned orbit_index, int unsigned bunch, bit port_error,
                                 output ulm_nibble struck);
    /*verilator no_inline_task*/
    wait_position(orbit_index, bunch - AUX_STRIKE_AHEAD);
    struck = env.current;
    if (port_error) begin
      env.digitizer.parity_fault_at[EXPOSURE_PORT] = env.crossing + AUX_STRIKE_AHEAD;
      env.coverage.sample_fault(0, 1);
    end
  endtask

  // The reducer's checker sees the inverted check bit of a summed count, so it pauses for the strike
  task automatic aux_count_flip(int unsigned bunch, acc_site_e site, string what);
    /*verilator no_inline_task*/
    do @(negedge clk); while (!(`ULM_ACC_GRP.valid === 1'b1 && `ULM_ACC_GRP.ctx.bunch == bunch));
`ifndef ULM_TB_NO_FAULTS
    $assertoff(0, `ULM_ACC_REDUCE.u_checker);
    acc_flip(site, 0, AUX_STRIKE_COUNT_BIT, what);
    repeat (2) @(negedge clk);
    $asserton(0, `ULM_ACC_REDUCE.u_checker);
`endif
  endtask

  // The struck port is left out of the bins by LE_SCAN_PORTS
  task automatic acc_flip_reducer_unscanned_count();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    aux_exposure_run_start(~8'(1 << EXPOSURE_PORT));
    plan_aux_strike(AUX_STRIKE_FIRST_ORBIT, AUX_STRIKE_BUNCH, 0, struck);
    aux_count_flip(AUX_STRIKE_BUNCH, ACC_SITE_PARTIAL_BIN, "bin 3 count of a port left out of the scan");
    aux_exposure_run_end();
    check_event(EV_AUX_DBE, 0, "no auxiliary word error");
    check_event(EV_AUX_SBE, 0, "no corrected auxiliary word");
    check_event(EV_PORT_PARITY, 0, "no port parity event");
  endtask

  // The struck port is in error in both struck crossings, each with a parity error of its own
  task automatic acc_flip_reducer_error_port_count();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    aux_exposure_run_start(8'hFF);
    plan_aux_strike(AUX_STRIKE_FIRST_ORBIT, AUX_STRIKE_BUNCH, 1, struck);
    aux_count_flip(AUX_STRIKE_BUNCH, ACC_SITE_PARTIAL_BIN, "bin 3 count of a port in error");
    plan_aux_strike(AUX_STRIKE_SECOND_ORBIT, AUX_STRIKE_BUNCH, 1, struck);
    aux_count_flip(AUX_STRIKE_BUNCH, ACC_SITE_PARTIAL_OOT, "out-of-time count of a port in error");
    aux_exposure_run_end();
    check_event(EV_PORT_PARITY, 2, "port parity events");
    check_event(EV_AUX_DBE, 0, "no auxiliary word error");
    check_event(EV_AUX_SBE, 0, "no corrected auxiliary word");
  endtask

  // The struck port is summed: each struck bunch's word is poisoned by its next update
  task automatic acc_flip_reducer_summed_count();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    bit missing;
    require_faults(missing);
    if (missing) return;
    aux_exposure_run_start(8'hFF);
    plan_aux_strike(AUX_STRIKE_FIRST_ORBIT, AUX_STRIKE_BUNCH, 0, struck);
    aux_count_flip(AUX_STRIKE_BUNCH, ACC_SITE_PARTIAL_BIN, "bin 3 count of a summed port");
    struck.aux_poison(AUX_STRIKE_BUNCH);
    plan_aux_strike(AUX_STRIKE_SECOND_ORBIT, AUX_STRIKE_BUNCH + 10, 0, struck);
    aux_count_flip(AUX_STRIKE_BUNCH + 10, ACC_SITE_PARTIAL_OOT, "out-of-time count of a summed port");
    struck.aux_poison(AUX_STRIKE_BUNCH + 10);
    aux_exposure_run_end();
    check_event(EV_AUX_DBE, 2, "poisoned auxiliary words");
    check_event(EV_AUX_SBE, 0, "no corrected auxiliary word");
    check_event(EV_PORT_PARITY, 0, "no port parity event");
  endtask

  // The accumulator's nibble port flags, one copy struck in the middle of the nibble
  task automatic acc_flip_nibble_flags();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    wait_active(bunch, 0);
`ifndef ULM_TB_NO_FAULTS
    voted = 64'(`ULM_ACC_HIST.flag_acc);
    acc_flip(ACC_SITE_NIBBLE_FLAGS, 0, HISTORY_FLAG_BIT + EXPOSURE_PORT, "nibble port flag of one copy");
    #0.2;
    check_voted("nibble port flags", voted, 64'(`ULM_ACC_HIST.flag_acc));
`endif
    exposure_run_end();
    check_event(EV_PORT_PARITY, 0, "no port parity event");
  endtask

  // The readout header, one copy of the tag struck while the readout is open
  task automatic acc_flip_readout_header();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(0, crossing, bunch, struck);
    do @(negedge clk); while (!(`ULM_ACC_HIST.readout_open === 1'b1 && `ULM_RDO_VALID === 1'b1));
`ifndef ULM_TB_NO_FAULTS
    voted = 64'(`ULM_ACC_HIST.header_tag);
    acc_flip(ACC_SITE_READOUT_HEADER, 0, HEADER_TAG_BIT, "readout tag bit 0 of one header copy");
    #0.2;
    check_voted("readout tag", voted, 64'(`ULM_ACC_HIST.header_tag));
`endif
    exposure_run_end();
    check_event(EV_HIST_DBE, 0, "no histogram word error");
  endtask

  // The double-bit flag of the decoded word, raised in the add cycle of a normal crossing. The word
  // is written with spoiled check bits, so the next update poisons it with its event.
  task automatic acc_flip_double_error_flag();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    int unsigned bank = EXPOSURE_PORT / 2;
    int add_phase = 2 * int'(bank) + 2 + EXPOSURE_PORT % 2;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    wait_active(bunch, add_phase);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_DOUBLE_ERROR, bank, 0, "double-bit flag of the decoded word");
`endif
    expect_word_error(struck, bunch, EXPOSURE_PORT, 0);
    exposure_run_end();
    check_event(EV_HIST_DBE, 1, "histogram word errors");
    check_event(EV_HIST_POISON, 1, "poisoned by the next update");
  endtask

  // EVENT REGISTERS
  // One copy of an event register is struck in the cycle in which it holds an event. The error
  // manager must count the event as sent.
  localparam int REPORT_CODE_BIT = 31;  // above tag, ports, bunch and the queued tag event
  localparam int BANK_EVENT_CODE_BIT = 2;  // above the tag
  localparam int ACC_EVENT_CODE_BIT = 17;  // above tag, port and bunch
  localparam int EVENT_PORT = 2;
  localparam int EVENT_AHEAD = 70;  // past the longest delay line, whose data is already sent

  // The port receiver's event output. The parity error is planted further ahead than the port's
  // delay, because the digitizer sends a crossing's data that many crossings early.
  task automatic acc_flip_port_event();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    env.digitizer.parity_fault_at[EVENT_PORT] = crossing + EVENT_AHEAD;
    env.coverage.sample_fault(0, 1);
    do @(negedge clk); while (tb_top.dut.err_prx.valid !== 1'b1);
`ifndef ULM_TB_NO_FAULTS
    voted = 64'(tb_top.dut.err_prx.ev.code);
    acc_flip(ACC_SITE_PORT_EVENT, 0, REPORT_CODE_BIT, "event code bit 0 of one copy of the port event");
    #0.2;
    check_voted("port event code", voted, 64'(tb_top.dut.err_prx.ev.code));
`endif
    exposure_run_end();
    check_event(EV_PORT_PARITY, 1, "port parity events");
    check_event(EV_PORT_TAG, 0, "no port tag event");
  endtask

  // Start of a single-bit error in the struck port's word of a bunch that this orbit has passed,
  // found by the next orbit's update
  task automatic plan_word_event(output ulm_nibble struck);
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    hist_flip(EXPOSURE_BUNCH - 20, EXPOSURE_PORT, 7);
    struck.hist_sbe++;
  endtask

  // The bank's event flag, code and tag
  task automatic acc_flip_bank_event();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    int unsigned bank = EXPOSURE_PORT / 2;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_word_event(struck);
`ifndef ULM_TB_NO_FAULTS
    case (bank)
      0: begin
        do @(negedge clk); while (`ULM_ACC_BANK(0).word_event !== 1'b1);
        voted = 64'(`ULM_ACC_BANK(0).word_event_code);
        acc_flip(ACC_SITE_BANK_EVENT, 0, BANK_EVENT_CODE_BIT, "event code bit 0 of one copy of the bank event");
        #0.2;
        check_voted("bank event code", voted, 64'(`ULM_ACC_BANK(0).word_event_code));
      end
      1: begin
        do @(negedge clk); while (`ULM_ACC_BANK(1).word_event !== 1'b1);
        voted = 64'(`ULM_ACC_BANK(1).word_event_code);
        acc_flip(ACC_SITE_BANK_EVENT, 1, BANK_EVENT_CODE_BIT, "event code bit 0 of one copy of the bank event");
        #0.2;
        check_voted("bank event code", voted, 64'(`ULM_ACC_BANK(1).word_event_code));
      end
      2: begin
        do @(negedge clk); while (`ULM_ACC_BANK(2).word_event !== 1'b1);
        voted = 64'(`ULM_ACC_BANK(2).word_event_code);
        acc_flip(ACC_SITE_BANK_EVENT, 2, BANK_EVENT_CODE_BIT, "event code bit 0 of one copy of the bank event");
        #0.2;
        check_voted("bank event code", voted, 64'(`ULM_ACC_BANK(2).word_event_code));
      end
      default: begin
        do @(negedge clk); while (`ULM_ACC_BANK(3).word_event !== 1'b1);
        voted = 64'(`ULM_ACC_BANK(3).word_event_code);
        acc_flip(ACC_SITE_BANK_EVENT, 3, BANK_EVENT_CODE_BIT, "event code bit 0 of one copy of the bank event");
        #0.2;
        check_voted("bank event code", voted, 64'(`ULM_ACC_BANK(3).word_event_code));
      end
    endcase
`endif
    exposure_run_end();
    check_event(EV_HIST_SBE, 1, "corrected words");
    check_event(EV_HIST_DBE, 0, "no histogram word error");
  endtask

  // The accumulator's event output register
  task automatic acc_flip_acc_event();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    bit missing;
    logic [63:0] voted;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_word_event(struck);
    do @(negedge clk); while (tb_top.dut.err_acc.valid !== 1'b1);
`ifndef ULM_TB_NO_FAULTS
    voted = 64'(tb_top.dut.err_acc.ev.code);
    acc_flip(ACC_SITE_ACC_EVENT, 0, ACC_EVENT_CODE_BIT, "event code bit 0 of one copy of the accumulator event");
    #0.2;
    check_voted("accumulator event code", voted, 64'(tb_top.dut.err_acc.ev.code));
`endif
    exposure_run_end();
    check_event(EV_HIST_SBE, 1, "corrected words");
    check_event(EV_HIST_DBE, 0, "no histogram word error");
  endtask

  // RAM READ ROW
  // One copy of the read row of the RAM wrapper under a bank, struck while the decoder reads the
  // struck port's word in a normal crossing. The vote hides it, so every record stays exact.
  task automatic acc_flip_bank_read_row();
    /*verilator no_inline_task*/
    longint crossing;
    int unsigned bunch;
    ulm_nibble struck;
    bit missing;
    int unsigned bank = EXPOSURE_PORT / 2;
    int decode_phase = 2 * int'(bank) + 1 + EXPOSURE_PORT % 2;
    require_faults(missing);
    if (missing) return;
    exposure_run_start();
    plan_strike(EXPOSURE_ORBIT, crossing, bunch, struck);
    wait_active(bunch, decode_phase);
`ifndef ULM_TB_NO_FAULTS
    acc_flip(ACC_SITE_BANK_READ_ROW, bank, 0, "one copy of the read row of the bank RAM");
`endif
    exposure_run_end();
    check_event(EV_HIST_DBE, 0, "no histogram word error");
    check_event(EV_HIST_SBE, 0, "no corrected word");
  endtask

  task automatic run_acc_exposure_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "acc_flip_port_word": acc_flip_port_word();
      "acc_flip_port_parity_bit": acc_flip_port_parity_bit();
      "acc_flip_edge_term": acc_flip_edge_term();
      "acc_flip_held_bin": acc_flip_held_bin();
      "acc_flip_active_count": acc_flip_active_count();
      "acc_flip_count_check_bit": acc_flip_count_check_bit();
      "acc_flip_old_word": acc_flip_old_word();
      "acc_flip_active_control": acc_flip_active_control();
      "acc_flip_port_context": acc_flip_port_context();
      "acc_flip_reducer_context": acc_flip_reducer_context();
      "acc_flip_reducer_port_flag": acc_flip_reducer_port_flag();
      "acc_flip_reducer_unscanned_count": acc_flip_reducer_unscanned_count();
      "acc_flip_reducer_error_port_count": acc_flip_reducer_error_port_count();
      "acc_flip_reducer_summed_count": acc_flip_reducer_summed_count();
      "acc_flip_nibble_flags": acc_flip_nibble_flags();
      "acc_flip_readout_header": acc_flip_readout_header();
      "acc_flip_double_error_flag": acc_flip_double_error_flag();
      "acc_flip_port_event": acc_flip_port_event();
      "acc_flip_bank_event": acc_flip_bank_event();
      "acc_flip_acc_event": acc_flip_acc_event();
      "acc_flip_bank_read_row": acc_flip_bank_read_row();
      default: found = 0;
    endcase
  endtask

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_ACC) begin
      case (acc_site_e'(flip_site))
        ACC_SITE_PORT_WORD: `TB_SITE_FLIP(`ULM_ACC_PDAT.hits[EXPOSURE_PORT])
        ACC_SITE_PORT_PARITY: `TB_SITE_FLIP(`ULM_ACC_PDAT.parity)
        ACC_SITE_EDGE_TERM: `TB_SITE_FLIP(`ULM_ACC_REDUCE.edge_hit[EXPOSURE_PORT])
        ACC_SITE_HELD_BIN: `TB_SITE_FLIP(`ULM_ACC_REDUCE.last_bin[EXPOSURE_PORT])
        ACC_SITE_ACTIVE_COUNT: `TB_SITE_FLIP(`ULM_ACC_HIST.act_counts.hits[EXPOSURE_PORT][1])
        ACC_SITE_COUNT_CHECK: `TB_SITE_FLIP(`ULM_ACC_GRP.check)
        ACC_SITE_OLD_WORD: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`ULM_ACC_BANK(0).word_data[2].hs)
            1: `TB_SITE_FLIP(`ULM_ACC_BANK(1).word_data[2].hs)
            2: `TB_SITE_FLIP(`ULM_ACC_BANK(2).word_data[2].hs)
            default: `TB_SITE_FLIP(`ULM_ACC_BANK(3).word_data[2].hs)
          endcase
        end
        ACC_SITE_ACTIVE_CONTROL: `TB_SITE_FLIP(`ULM_ACC_HIST.u_act.g_copy[0].u_copy.state)
        ACC_SITE_PORT_CONTEXT: `TB_SITE_FLIP(tb_top.dut.u_port_rx.u_out.g_copy[1].u_copy.state)
        ACC_SITE_REDUCER_CONTEXT: `TB_SITE_FLIP(`ULM_ACC_REDUCE.u_out.g_copy[2].u_copy.state)
        ACC_SITE_REDUCER_PORT_FLAG: `TB_SITE_FLIP(`ULM_ACC_REDUCE.u_out.g_copy[0].u_copy.state)
        ACC_SITE_NIBBLE_FLAGS: `TB_SITE_FLIP(`ULM_ACC_HIST.u_history.g_copy[1].u_copy.state)
        ACC_SITE_READOUT_HEADER: `TB_SITE_FLIP(`ULM_ACC_HIST.u_header.g_copy[0].u_copy.state)
        ACC_SITE_DOUBLE_ERROR: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP_SCALAR(`ULM_ACC_BANK(0).s2_dbe)
            1: `TB_SITE_FLIP_SCALAR(`ULM_ACC_BANK(1).s2_dbe)
            2: `TB_SITE_FLIP_SCALAR(`ULM_ACC_BANK(2).s2_dbe)
            default: `TB_SITE_FLIP_SCALAR(`ULM_ACC_BANK(3).s2_dbe)
          endcase
        end
        ACC_SITE_PORT_EVENT: `TB_SITE_FLIP(tb_top.dut.u_port_rx.u_report.g_copy[2].u_copy.state)
        ACC_SITE_BANK_EVENT: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`ULM_ACC_BANK(0).u_event.g_copy[0].u_copy.state)
            1: `TB_SITE_FLIP(`ULM_ACC_BANK(1).u_event.g_copy[0].u_copy.state)
            2: `TB_SITE_FLIP(`ULM_ACC_BANK(2).u_event.g_copy[0].u_copy.state)
            default: `TB_SITE_FLIP(`ULM_ACC_BANK(3).u_event.g_copy[0].u_copy.state)
          endcase
        end
        ACC_SITE_ACC_EVENT: `TB_SITE_FLIP(`ULM_ACC_HIST.u_event.g_copy[1].u_copy.state)
        ACC_SITE_PARTIAL_BIN: `TB_SITE_FLIP(`ULM_ACC_REDUCE.partial_bin[AUX_STRIKE_BIN][EXPOSURE_PORT])
        ACC_SITE_PARTIAL_OOT: `TB_SITE_FLIP(`ULM_ACC_REDUCE.partial_oot[EXPOSURE_PORT])
        ACC_SITE_BANK_READ_ROW: begin
          case (flip_site_index)
            0: `TB_SITE_FLIP(`ULM_ACC_BANK(0).u_ram.g_macro.g_mux.u_row.g_copy[1].u_copy.state)
            1: `TB_SITE_FLIP(`ULM_ACC_BANK(1).u_ram.g_macro.g_mux.u_row.g_copy[1].u_copy.state)
            2: `TB_SITE_FLIP(`ULM_ACC_BANK(2).u_ram.g_macro.g_mux.u_row.g_copy[1].u_copy.state)
            default: `TB_SITE_FLIP(`ULM_ACC_BANK(3).u_ram.g_macro.g_mux.u_row.g_copy[1].u_copy.state)
          endcase
        end
        default: ;
      endcase
    end
  end
`endif
