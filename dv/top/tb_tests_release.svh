  // RELEASE CHECKS OF THE LATER FEATURES

  localparam int STR_CLASS_RAM = 20;

  bit class_stuck;  // bit 7 of class RAM word 5 held at 1

`ifndef ULM_TB_NO_FAULTS
  always @(negedge clk) begin
    if (class_stuck) `ULM_AG_CLASS_CORE(0).mem[5][7] = 1'b1;
  end
`endif

  task automatic expect_value(bit [31:0] value, bit [31:0] expected, string what);
    /*verilator no_inline_task*/
    if (value != expected) begin
      test_errors++;
      $error("%s: %08h, expected %08h", what, value, expected);
    end else $display("%s: %08h", what, value);
  endtask

  task automatic expect_nonzero(bit [9:0] addr, string what);
    /*verilator no_inline_task*/
    bit [31:0] value;
    read_reg(addr, value);
    if (value == 0) begin
      test_errors++;
      $error("%s: register %03h reads 0, the test needs it raised here", what, addr);
    end else $display("%s: register %03h = %08h", what, addr, value);
  endtask

  task automatic wait_selftest_end(output bit [31:0] status);
    /*verilator no_inline_task*/
    longint limit = env.crossing + SELFTEST_CROSSINGS;
    do read_reg(REG_STATUS, status); while (status[ST_SELFTEST_BUSY] && env.crossing < limit);
    if (status[ST_SELFTEST_BUSY] || !status[ST_SELFTEST_DONE]) begin
      test_errors++;
      $error("self-test still running after %0d crossings, STATUS %08h", SELFTEST_CROSSINGS, status);
    end
    env.selftest_finished();
  endtask

  function automatic bit [31:0] template_word_of(int unsigned template_index, int unsigned word);
    return {cfg.h_of(template_index, 2 * word + 2), cfg.h_of(template_index, 2 * word + 1)};
  endfunction

  // Scan mode at n = 4 with both sections, the later registers away from reset and every template in use
  task automatic release_settings();
    /*verilator no_inline_task*/
    scan_settings(80, 4, 8);
    cfg.sec_aux = 1;
    cfg.sec_bkg = 1;
    cfg.le_scan_ports = 8'hA5;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.oot_first[p] = 3'd5;
      cfg.oot_last[p] = 3'd7;
    end
    set_pair(0, 5, 5);
    set_pair(1, 4, 6);
    set_pair(2, 5, 18);
    set_pair(3, 30, 1);
    spread_selection();
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      for (int k = 1; k <= TB_MAX_K; k++) cfg.set_h(t, k, 16'(100 * t + k));
    end
    $display("%s", cfg.describe());
  endtask

  task automatic check_later_registers(string when);
    /*verilator no_inline_task*/
    bit [31:0] word;
    check_reg(REG_RECORD_SECTIONS, 32'h3, {"RECORD_SECTIONS ", when});
    check_reg(REG_LE_SCAN_PORTS, {24'b0, cfg.le_scan_ports}, {"LE_SCAN_PORTS ", when});
    for (int i = 0; i < 2; i++) begin
      check_reg(REG_COINC_PAIR + 10'(i), {3'b0, cfg.coinc_b[2*i+1], 3'b0, cfg.coinc_a[2*i+1], 3'b0,
                                          cfg.coinc_b[2*i], 3'b0, cfg.coinc_a[2*i]}, {"COINC_PAIR ", when});
      for (int k = 0; k < 4; k++) word[8*k+:8] = {2'b0, cfg.oot_last[4*i+k], cfg.oot_first[4*i+k]};
      check_reg(REG_OOT_WINDOW + 10'(i), word, {"OOT_WINDOW ", when});
    end
    check_reg(REG_SCAN_CONTROL, 32'h1, {"SCAN_CONTROL ", when});
    check_reg(REG_TEMPLATE_SELECT0, cfg.template_select_word(0), {"TEMPLATE_SELECT0 ", when});
    check_reg(REG_TEMPLATE_SELECT1, cfg.template_select_word(1), {"TEMPLATE_SELECT1 ", when});
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      check_reg(template_base(t), template_word_of(t, 0), $sformatf("template %0d word 0 %s", t, when));
      check_reg(template_base(t) + 10'd63, template_word_of(t, 63), $sformatf("template %0d word 63 %s", t, when));
    end
  endtask

  // TEMPLATE WORDS DURING A SELF-TEST
  // Templates 1 to 3 are refused and counted while the self-test runs and read 0 then, the selection is
  // taken, and the self-test leaves every template word at 0.
  task automatic release_template_writes_in_selftest();
    /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] refused;
    ulm_frame start;
    ulm_frame word_read;
    ulm_frame status_read;
    short_orbit(80);
    hardware_reset();
    configure();
    write_reg(REG_COEF_HT1 + 10'd3, 32'h1111_2222);
    write_reg(REG_COEF_HT2 + 10'd17, 32'h3333_4444);
    write_reg(REG_COEF_HT3 + 10'd63, 32'h5555_6666);
    write_reg(REG_TEMPLATE_SELECT0, 32'hE4E4_E4E4);
    check_reg(REG_COEF_HT1 + 10'd3, 32'h1111_2222, "template 1 word 3 while idle");
    check_reg(REG_COEF_HT2 + 10'd17, 32'h3333_4444, "template 2 word 17 while idle");
    check_reg(REG_COEF_HT3 + 10'd63, 32'h5555_6666, "template 3 word 63 while idle");
    read_reg(REG_RF_COUNTER + RFC_WRITE_REFUSED, refused);

    // The frames follow the start back to back, and STATUS read after the writes shows that they all
    // fell in the self-test
    start = ulm_frame::write(cfg.chip_id, REG_SELFTEST, 32'h1);
    word_read = ulm_frame::read(cfg.chip_id, REG_COEF_HT1 + 10'd3);
    status_read = ulm_frame::read(cfg.chip_id, REG_STATUS);
    env.commands.push(start);
    env.commands.push(word_read);
    env.push_write(REG_COEF_HT1 + 10'd3, 32'hAAAA_0001);
    env.push_write(REG_COEF_HT2 + 10'd17, 32'hAAAA_0002);
    env.push_write(REG_COEF_HT3 + 10'd63, 32'hAAAA_0003);
    env.commands.push(status_read);
    env.push_write(REG_TEMPLATE_SELECT1, 32'h1B1B_1B1B);
    wait_commands();
    wait_readback(word_read, "template word read during the self-test");
    wait_readback(status_read, "STATUS read after the template writes");
    if (!status_read.readback[ST_SELFTEST_BUSY]) begin
      test_errors++;
      $error("the self-test ended before the template writes, STATUS %08h", status_read.readback);
    end
    expect_value(word_read.readback, 32'h0, "template 1 word 3 read during the self-test");

    wait_selftest_end(status);
    check_reg(REG_SELFTEST_RESULT, 32'h0, "self-test result");
    check_counter(RFC_WRITE_REFUSED, refused + 3, "template words refused during the self-test");
    check_counter(RFC_SELFTEST_REFUSED, 0, "self-test accepted");
    check_reg(REG_TEMPLATE_SELECT0, 32'hE4E4_E4E4, "selection written before the self-test");
    check_reg(REG_TEMPLATE_SELECT1, 32'h1B1B_1B1B, "selection written during the self-test");
    for (int i = 0; i < 3 * 64; i++) check_reg(REG_COEF_HT1 + 10'(i), 32'h0, "template word after the self-test");
  endtask

  // SELF-TEST OF THE CLASS RAM
  // A bit stuck at 1 in the afterglow class RAM and in the auxiliary RAM of slot 0 fails those two
  // bits of the result and no other
  task automatic release_selftest_class_ram();
    /*verilator no_inline_task*/
    bit [31:0] status;
    short_orbit(80);
    hardware_reset();
    crossings(IDLE_GUARD + 2);
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    do read_reg(REG_STATUS, status); while (status[ST_COEF_INIT] && env.crossing < 100000);
    class_stuck = 1;
    aux_stuck = 3'b010;
    write_reg(REG_SELFTEST, 32'h1);
    wait_selftest_end(status);
    class_stuck = 0;
    aux_stuck = '0;
    check_reg(REG_SELFTEST_RESULT, (32'h1 << STR_CLASS_RAM) | (32'h1 << STR_SLOT_AUX),
              "self-test result with stuck bits in the class RAM and the auxiliary RAM of slot 0");
    write_reg(REG_SELFTEST, 32'h1);
    wait_selftest_end(status);
    check_reg(REG_SELFTEST_RESULT, 32'h0, "self-test result once the bits are free");
  endtask

  // HARDWARE RESET IN A SCAN RUN
  // Every later register, the step number, the template words and the new counters return to their
  // reset values
  task automatic release_hw_reset_values();
    /*verilator no_inline_task*/
    ulm_frame frame;
    release_settings();
    hardware_reset();
    configure();
    check_later_registers("before the hardware reset");
    step_at(bunch_of_next_orbit(39), 16'h0BAD, frame);
    crossings(2 * cfg.orbit_len);
    start_run();
    wait_nibbles(1);
    step_in_orbit(3, 39, 16'h1234, frame);
    wait_position(5, 10);
    step_in_orbit(6, 39, 16'h4321, frame, 9);
    crossings(IDLE_GUARD + 4);
    check_scan_status("SCAN_STATUS after a step and a flush");
    expect_nonzero(REG_RF_COUNTER + RFC_STEP_IGNORED, "step before the run");
    expect_nonzero(REG_EM_COUNTER + EV_SCAN_OPEN, "nibbles opened in scan mode");
    expect_nonzero(REG_EM_COUNTER + EV_STEP_UNCERTAIN, "flush in scan mode");

    wait_position(2, 33);
    hardware_reset();
    crossings(IDLE_GUARD + 2);
    check_reg(REG_RECORD_SECTIONS, 32'h0, "RECORD_SECTIONS after the hardware reset");
    check_reg(REG_LE_SCAN_PORTS, 32'hFF, "LE_SCAN_PORTS after the hardware reset");
    check_reg(REG_COINC_PAIR, 32'h0, "COINC_PAIR0 after the hardware reset");
    check_reg(REG_COINC_PAIR + 1, 32'h0, "COINC_PAIR1 after the hardware reset");
    check_reg(REG_OOT_WINDOW, 32'h0707_0707, "OOT_WINDOW0 after the hardware reset");
    check_reg(REG_OOT_WINDOW + 1, 32'h0707_0707, "OOT_WINDOW1 after the hardware reset");
    check_reg(REG_SCAN_CONTROL, 32'h0, "SCAN_CONTROL after the hardware reset");
    check_reg(REG_NIBBLE_SIZE, 32'h8, "NIBBLE_SIZE after the hardware reset");
    check_reg(REG_SCAN_STATUS, 32'h0, "SCAN_STATUS after the hardware reset");
    check_reg(REG_TEMPLATE_SELECT0, 32'h0, "TEMPLATE_SELECT0 after the hardware reset");
    check_reg(REG_TEMPLATE_SELECT1, 32'h0, "TEMPLATE_SELECT1 after the hardware reset");
    check_counter(RFC_STEP_IGNORED, 0, "RFC_STEP_IGNORED after the hardware reset");
    for (int code = EV_AUX_SBE; code < EM_CODES_USED; code++) check_event(code, 0, "event counter after the hardware reset");
    for (int i = 0; i < 3 * 64; i++) check_reg(REG_COEF_HT1 + 10'(i), 32'h0, "template word after the hardware reset");
    drain();
  endtask

  // SOFT RESET AND CLEAR
  // A soft reset clears the step number and keeps the sticky step-uncertain flag, every register and
  // every counter. CLEAR then zeroes the new counters.
  task automatic release_soft_reset_and_clear();
    /*verilator no_inline_task*/
    ulm_frame frame;
    bit [31:0] opened;
    bit [31:0] uncertain;
    release_settings();
    hardware_reset();
    configure();
    step_at(bunch_of_next_orbit(39), 16'h0BAD, frame);
    crossings(2 * cfg.orbit_len);
    check_counter(RFC_STEP_IGNORED, 1, "step before the run");
    start_run();
    wait_nibbles(1);
    step_in_orbit(3, 39, 16'h0A5A, frame);
    wait_position(5, 10);
    check_reg(REG_SCAN_STATUS, 32'h8000_0A5A, "SCAN_STATUS after the step");
    step_in_orbit(6, 39, 16'h5A5A, frame, 9);
    crossings(IDLE_GUARD + 4);

    // The soft reset acts at an orbit start of the nibble after, never in a restart orbit
    wait_nibbles(1);
    wait_position(3, 10);
    random_fast(OPC_SOFT_RESET);
    wait_position(1, 10);
    check_reg(REG_SCAN_STATUS, 32'hC000_0000, "SCAN_STATUS after the soft reset");
    check_scan_status("SCAN_STATUS after the soft reset, as the model sees it");
    check_later_registers("after the soft reset");
    check_counter(RFC_STEP_IGNORED, 1, "RFC_STEP_IGNORED after the soft reset");
    read_reg(REG_EM_COUNTER + EV_STEP_UNCERTAIN, uncertain);
    expect_value(uncertain, env.uncertain_events, "EV_STEP_UNCERTAIN after the soft reset");
    if (uncertain == 0) begin
      test_errors++;
      $error("the flushed step raised no EV_STEP_UNCERTAIN");
    end

    // An accepted step clears the flag
    step_in_orbit(5, 39, 16'h00C3, frame);
    wait_position(7, 10);
    check_reg(REG_SCAN_STATUS, 32'h8000_00C3, "SCAN_STATUS after a step following the soft reset");
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(3);
    read_reg(REG_EM_COUNTER + EV_SCAN_OPEN, opened);
    expect_value(opened, env.scan_opens, "EV_SCAN_OPEN before CLEAR");

    write_reg(REG_CLEAR, 32'h1);
    check_counter(RFC_STEP_IGNORED, 0, "RFC_STEP_IGNORED after CLEAR");
    for (int code = EV_AUX_SBE; code < EM_CODES_USED; code++) check_event(code, 0, "event counter after CLEAR");
    check_later_registers("after CLEAR");
  endtask

  task automatic run_release_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "release_template_writes_in_selftest": release_template_writes_in_selftest();
      "release_selftest_class_ram": release_selftest_class_ram();
      "release_hw_reset_values": release_hw_reset_values();
      "release_soft_reset_and_clear": release_soft_reset_and_clear();
      default: known = 0;
    endcase
  endtask
