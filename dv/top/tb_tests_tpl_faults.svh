  // TEMPLATE FAULT TESTS

  typedef enum int {
    TPL_SITE_WINDOW,
    TPL_SITE_RING
  } tpl_site_e;

  localparam int TPL_UNUSED_SERIES = 3;
  localparam int TPL_USED_SERIES = 1;
  localparam int TPL_CLASS_PORT = 3;  // its four groups form class 1, the others class 0
  localparam int TPL_STRUCK_BUNCH = 40;
  localparam int TPL_WINDOW_ENTRY = 37;
  localparam int TPL_RING_LANE = 2;
  localparam int TPL_RING_ENTRY = 5;
  localparam int TPL_SERIES_DELAY = 150 * 32;  // cycles after the job start, inside the second of three passes
  localparam int TPL_PASS_WAIT = 40_000;

  int unsigned tpl_flip_series;

  // EVENTS OF THE AFTERGLOW UNIT
  bit tpl_watch;
  bit [31:0] tpl_parity_events[$];  // a field of each EV_PARITY
  int unsigned tpl_slot_writes;  // result writes of the job, which only its last pass makes

  always @(posedge clk) begin
    if (tpl_watch && `ULM_ERR_AG.valid === 1'b1 && `ULM_ERR_AG.ev.code == EV_PARITY) begin
      tpl_parity_events.push_back(`ULM_ERR_AG.ev.a);
    end
    if (tpl_watch && `ULM_SLOT_AG.req === 1'b1 && `ULM_SLOT_AG.we === 1'b1) tpl_slot_writes++;
  end

  function automatic void tpl_watch_job();
    tpl_parity_events.delete();
    tpl_slot_writes = 0;
    tpl_watch = 1;
  endfunction

  // SERIES FLIPS
`define TB_TPL_SERIES_FLIP(series) \
  begin \
    if (tpl_site_e'(flip_site) == TPL_SITE_WINDOW) `TB_SITE_FLIP(`ULM_AG_SERIES_HISTORY(series, flip_site_index)) \
    else `TB_SITE_FLIP(`ULM_AG_SERIES_RING(series, TPL_RING_LANE)[flip_site_index]) \
  end

`ifndef ULM_TB_NO_FAULTS
  always @(flip_request) begin
    if (flip_unit == FLIP_UNIT_TPL) begin
      case (tpl_flip_series)
        0: `TB_TPL_SERIES_FLIP(0)
        1: `TB_TPL_SERIES_FLIP(1)
        2: `TB_TPL_SERIES_FLIP(2)
        default: `TB_TPL_SERIES_FLIP(3)
      endcase
    end
  end
`endif

  task automatic tpl_series_flip(tpl_site_e site, int unsigned series, int unsigned index, int unsigned bit_index);
    /*verilator no_inline_task*/
    logic [1023:0] old_value;
    logic [1023:0] new_value;
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    @(negedge clk);
    tpl_flip_series = series;
    request_flip(FLIP_UNIT_TPL, site, index, bit_index, old_value, new_value);
    if (64'(old_value) === 64'(new_value)) begin
      test_errors++;
      $error("the flip left %s %0d of series %0d at %0h: check its path in ulm_fault_paths.svh", site.name(), index,
             series, 64'(old_value));
    end
    flips_done++;
    $display("cycle %0d crossing %0d: flipped bit %0d of %s %0d in series %0d, %0h to %0h", cycles, env.crossing,
             bit_index, site.name(), index, series, 64'(old_value), 64'(new_value));
  endtask

  // SETTINGS
  // With `class_port` >= 0 that port's groups select template 1 and the others template 0. Otherwise
  // group g selects g mod 3, so no group selects template 3.
  task automatic tpl_settings(int class_port, int unsigned depth);
    /*verilator no_inline_task*/
    short_orbit(80);
    cfg.afterglow_k = depth;
    for (int g = 0; g < TB_GROUPS; g++) begin
      if (class_port >= 0) cfg.template_sel[g] = g / TB_GROUPS_PER_PORT == class_port ? 2'd1 : 2'd0;
      else cfg.template_sel[g] = 2'(g % 3);
    end
    if (class_port >= 0) cfg.group_enable[TB_GROUPS_PER_PORT*class_port+:TB_GROUPS_PER_PORT] = '1;
    for (int t = 0; t < TB_TEMPLATES; t++) begin
      for (int k = 1; k <= TB_MAX_K; k++) begin
        cfg.set_h(t, k, k <= int'(depth) ? 16'($urandom_range(1, 1500) >> (k > 4 ? 3 : 0)) : 16'(0));
      end
    end
  endtask

  task automatic tpl_all_filled();
    /*verilator no_inline_task*/
    foreach (cfg.fill[b]) cfg.fill[b] = 1;
  endtask

  // PREDICTION
  // The struck nibble's record again, with the marks of its failed series, the pedestal rule and the
  // class RAM and slot word errors the test reported
  function automatic bit [TB_NUM_SLOTS-1:0] tpl_repredict(ulm_nibble struck);
    ulm_expected_record rec;
    bit marked[];
    bit [TB_NUM_SLOTS-1:0] marks = '0;
    if (struck != env.last_finished || struck.dropped) begin
      test_errors++;
      $error("nibble %0d can no longer be predicted again", struck.number);
      return marks;
    end
    env.model.undo_stray_update(struck);
    void'(env.model.finish_nibble(struck));
    if (env.model.series_marks(struck, marked)) struck.ag_parity = 1;
    if (struck.series_bad != 0) struck.parity_flag = 1;
    env.model.undo_stray_update(struck);
    rec = env.model.finish_nibble(struck);
    env.model.series_fault_record(struck, rec, marked);
    env.scoreboard.add(rec);
    foreach (marked[b]) marks[b] = marked[b];
    $display("nibble %0d: %0d bunches marked by series %b, pedestal marked %0d", struck.number, $countones(marks),
             struck.series_bad, struck.ag_parity);
    return marks;
  endfunction

  // Two nibbles, then the correction of nibble 1 starts
  task automatic tpl_run_to_job(output ulm_nibble struck);
    /*verilator no_inline_task*/
    int unsigned slot;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);
    struck = env.last_finished;
    wait_job_start(slot);
    tpl_watch_job();
  endtask

  // The afterglow unit's EV_PARITY events of the job, in order: {unit, field, index} of each
  task automatic tpl_check_parity_events(bit [31:0] expected[$]);
    /*verilator no_inline_task*/
    tpl_watch = 0;
    if (tpl_parity_events.size() != expected.size()) begin
      test_errors++;
      $error("%0d EV_PARITY events of the afterglow unit in the job, expected %0d", tpl_parity_events.size(),
             expected.size());
    end
    foreach (tpl_parity_events[i]) begin
      bit [31:0] got = tpl_parity_events[i];
      $display("afterglow EV_PARITY %0d: unit %0d field %0d index %0d", i, got[31:28], got[27:24], got[23:0]);
      if (i < expected.size() && (got[31:24] != expected[i][31:24] || got[1:0] != expected[i][1:0] &&
                                 expected[i][27:24] == ulm_pkg::AG_FIELD_SERIES)) begin
        test_errors++;
        $error("EV_PARITY %0d of the afterglow unit: a = %08h, expected unit %0d field %0d%s", i, got,
               expected[i][31:28], expected[i][27:24],
               expected[i][27:24] == ulm_pkg::AG_FIELD_SERIES ? $sformatf(" series %0d", expected[i][1:0]) : "");
      end
    end
  endtask

  bit [31:0] no_events[$];

  function automatic bit [31:0] tpl_series_event(int unsigned series);
    return {4'(ulm_pkg::UNIT_AG), ulm_pkg::AG_FIELD_SERIES, 24'(series)};
  endfunction

  // The pedestal field of the afterglow unit's EV_PARITY
  localparam bit [3:0] TPL_FIELD_PEDESTAL = 4'd4;

  // The strike must fall before the last pass, so no result may have been written yet
  task automatic tpl_strike_series(tpl_site_e site, int unsigned series, int unsigned index, int unsigned bit_index);
    /*verilator no_inline_task*/
    clocks(TPL_SERIES_DELAY);
    if (`ULM_JOB.busy !== 1'b1 || tpl_slot_writes != 0) begin
      test_errors++;
      $error("the strike would fall in the last pass or after the job (busy %b, %0d result writes)", `ULM_JOB.busy,
             tpl_slot_writes);
    end
    tpl_series_flip(site, series, index, bit_index);
  endtask

  task automatic tpl_run_end(int unsigned records, int unsigned parity_events);
    /*verilator no_inline_task*/
    fault_run_end(records);
    check_event(EV_PARITY, parity_events, "parity events");
    check_event(EV_TIMEOUT, 0, "no timeout");
    check_event(EV_ILLEGAL, 0, "no illegal state");
  endtask

  // UNUSED SERIES
  // Series 3 runs on raw mu and feeds no bunch, so its failure only shows as the event
  task automatic tpl_flip_unused_series(tpl_site_e site);
    /*verilator no_inline_task*/
    ulm_nibble struck;
    bit [TB_NUM_SLOTS-1:0] marks;
    tpl_settings(-1, 128);
    tpl_run_to_job(struck);
    tpl_strike_series(site, TPL_UNUSED_SERIES, site == TPL_SITE_WINDOW ? TPL_WINDOW_ENTRY : TPL_RING_ENTRY, 5);
    struck.series_bad[TPL_UNUSED_SERIES] = 1;
    marks = tpl_repredict(struck);
    if (marks != 0 || struck.ag_parity) begin
      test_errors++;
      $error("model: series %0d marks %0d bunches of nibble %0d", TPL_UNUSED_SERIES, $countones(marks), struck.number);
    end
    wait_job_done();
    tpl_check_parity_events('{tpl_series_event(TPL_UNUSED_SERIES)});
    tpl_run_end(3, 1);
  endtask

  task automatic wait_job_done();
    /*verilator no_inline_task*/
    longint deadline = cycles + TPL_PASS_WAIT;
    while (`ULM_JOB.done !== 1'b1 && cycles < deadline) @(posedge clk);
    if (`ULM_JOB.done !== 1'b1) begin
      test_errors++;
      $error("the struck correction did not end within %0d cycles", TPL_PASS_WAIT);
    end
    clocks(4);
  endtask

  // USED SERIES
  // Class 1 is port 3's groups. Its series is struck in the window with the empty bunches of the abort
  // gap, so the pedestal takes marked values. The ring is struck with every bunch filled and a double-bit
  // error in port 3's word of one bunch, whose combined value then takes series 0 alone and stays exact.
  task automatic tpl_flip_used_series(tpl_site_e site);
    /*verilator no_inline_task*/
    ulm_nibble struck;
    bit [TB_NUM_SLOTS-1:0] marks;
    bit [31:0] events[$];
    tpl_settings(TPL_CLASS_PORT, 128);
    if (site == TPL_SITE_RING) tpl_all_filled();
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    if (site == TPL_SITE_RING) begin
      wait_position((1 << cfg.nibble_size) - 1, TPL_STRUCK_BUNCH + 20);
      hist_flip(TPL_STRUCK_BUNCH, TPL_CLASS_PORT, 3);
      hist_flip(TPL_STRUCK_BUNCH, TPL_CLASS_PORT, 40);
      env.current.uncorrectable(TPL_STRUCK_BUNCH, TPL_CLASS_PORT);
    end
    wait_nibbles(1);
    struck = env.last_finished;
    begin
      int unsigned slot;
      wait_job_start(slot);
    end
    tpl_watch_job();
    tpl_strike_series(site, TPL_USED_SERIES, site == TPL_SITE_WINDOW ? TPL_WINDOW_ENTRY : TPL_RING_ENTRY, 5);
    struck.series_bad[TPL_USED_SERIES] = 1;
    marks = tpl_repredict(struck);
    events.push_back(tpl_series_event(TPL_USED_SERIES));
    if (site == TPL_SITE_WINDOW) begin
      if (!struck.ag_parity) begin
        test_errors++;
        $error("model: no empty bunch of nibble %0d takes series %0d", struck.number, TPL_USED_SERIES);
      end
      events.push_back({4'(ulm_pkg::UNIT_AG), TPL_FIELD_PEDESTAL, 24'(0)});
    end else if (struck.ag_parity || marks[TPL_STRUCK_BUNCH] || marks == 0) begin
      test_errors++;
      $error("model: bunch %0d marked %0d, %0d bunches marked, pedestal marked %0d", TPL_STRUCK_BUNCH,
             marks[TPL_STRUCK_BUNCH], $countones(marks), struck.ag_parity);
    end
    wait_job_done();
    tpl_check_parity_events(events);
    tpl_run_end(3, events.size());
  endtask

  // CLASS RAM
  // The word of one filled bunch is struck in the last pass before the unit reads it there, so one read
  // finds the error. Bits 13 and 14 of class 0's value give a large change that the recursion carries.
  localparam int TPL_CLASS_VALUE_BIT = 13;

  task automatic tpl_wait_last_pass();
    /*verilator no_inline_task*/
    longint deadline = cycles + TPL_PASS_WAIT;
    while (tpl_slot_writes == 0 && cycles < deadline) @(posedge clk);
    if (tpl_slot_writes == 0) begin
      test_errors++;
      $error("no result write of the correction within %0d cycles", TPL_PASS_WAIT);
    end
  endtask

  // Class 0's value of the struck bunch must sit in bits 15:0 of its word
  task automatic tpl_check_class_word();
    /*verilator no_inline_task*/
    int unsigned count = env.model.class_count(TPL_STRUCK_BUNCH, 0);
    int unsigned value = env.model.class_value(TPL_STRUCK_BUNCH, 0);
    logic [CLASS_MACRO_W-1:0] word = class_peek(TPL_STRUCK_BUNCH);
    $display("class word of bunch %0d: %032h, class 0 of %0d groups at %04h", TPL_STRUCK_BUNCH, word, count, value);
    if (word[15:0] !== 16'(value) || count == 0) begin
      test_errors++;
      $error("class 0's value of bunch %0d reads %04h in its word, expected %04h from %0d groups", TPL_STRUCK_BUNCH,
             word[15:0], value, count);
    end
  endtask

  task automatic tpl_class_ram_error(bit double);
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned next = TPL_STRUCK_BUNCH + 1;
    bit [15:0] fault_free;
    longint deadline;
    tpl_settings(TPL_CLASS_PORT, 16);
    tpl_all_filled();
    tpl_run_to_job(struck);
    tpl_wait_last_pass();
    tpl_check_class_word();
    fault_free = env.scoreboard.expected[struck.number].words[REC_HEADER_WORDS+next][31:16];
    class_flip(TPL_STRUCK_BUNCH, TPL_CLASS_VALUE_BIT + 1);
    if (double) class_flip(TPL_STRUCK_BUNCH, TPL_CLASS_VALUE_BIT);
    $display("crossing %0d: class word of bunch %0d struck at %0d bit%s", env.crossing, TPL_STRUCK_BUNCH,
             double ? 2 : 1, double ? "s" : "");
    if (double) struck.class_dbe_bunch = TPL_STRUCK_BUNCH;
    else struck.class_sbe = 1;
    void'(tpl_repredict(struck));
    wait_job_done();
    tpl_check_parity_events(no_events);

    // The changed value reaches the next bunch through h[1]
    if (double) begin
      deadline = cycles + TPL_PASS_WAIT;
      while (!(env.sink.words.size() > REC_HEADER_WORDS + next && env.sink.words[1] == struck.number) &&
             cycles < deadline) begin
        @(posedge clk);
      end
      if (env.sink.words.size() <= REC_HEADER_WORDS + next || env.sink.words[1] != struck.number) begin
        test_errors++;
        $error("bunch word %0d of record %0d was not seen", next, struck.number);
      end else if (env.sink.words[REC_HEADER_WORDS+next][31:16] == fault_free) begin
        test_errors++;
        $error("corrected value of bunch %0d is %04h as without the error: the decoded value was not used", next,
               fault_free);
      end else begin
        $display("corrected value of bunch %0d is %04h, %04h without the error", next,
                 env.sink.words[REC_HEADER_WORDS+next][31:16], fault_free);
      end
    end
    tpl_run_end(3, 0);
    check_event(int'(ulm_pkg::EV_SLOT_SBE), double ? 0 : 1, "class words corrected");
    check_event(int'(ulm_pkg::EV_SLOT_DBE), double ? 1 : 0, "class words uncorrectable");
  endtask

  // SLOT WORD
  // The slot word of a filled bunch is struck in the last pass before the unit reads it for the
  // write-back, which now marks that bunch alone
  localparam int TPL_SLOT_BITS[2] = '{3, 9};

  task automatic tpl_slot_word_dbe();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    int unsigned slot;
    tpl_settings(TPL_CLASS_PORT, 16);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);
    struck = env.last_finished;
    wait_job_start(slot);
    tpl_watch_job();
    tpl_wait_last_pass();
    slot_flip(slot, TPL_STRUCK_BUNCH, TPL_SLOT_BITS[0]);
    slot_flip(slot, TPL_STRUCK_BUNCH, TPL_SLOT_BITS[1]);
    flips_done += 2;
    $display("crossing %0d: slot %0d word of bunch %0d struck at bits %0d and %0d", env.crossing, slot,
             TPL_STRUCK_BUNCH, TPL_SLOT_BITS[0], TPL_SLOT_BITS[1]);
    struck.slot_dbe_bunch = TPL_STRUCK_BUNCH;
    void'(tpl_repredict(struck));
    wait_job_done();
    tpl_check_parity_events(no_events);
    tpl_run_end(3, 0);
    check_event(int'(ulm_pkg::EV_SLOT_SBE), 0, "slot words corrected");
    check_event(int'(ulm_pkg::EV_SLOT_DBE), 1, "slot words uncorrectable");
  endtask

  // HELD INTO THE NEXT READOUT
  // The coefficient loads are never acknowledged, and neither the unit's progress bound nor the
  // formatter's runs out, so the unit is still reloading when nibble 2's readout starts. That start ends the correction as an illegal state
  // of nibble 1. Nibble 2's slot then waits in CORRECT until the reinit at nibble 3's readout, which drops
  // it as well, and nibble 3 must be exact.
  localparam int TPL_FAULT_DELAY = 4;  // the fault rises within two cycles of the detection

  task automatic tpl_ag_held_into_readout();
    /*verilator no_inline_task*/
    ulm_nibble struck;
    ulm_nibble waiting;
    int unsigned slot;
    int unsigned starts = 0;
    longint deadline;
    tpl_settings(TPL_CLASS_PORT, 16);
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);
    struck = env.last_finished;
    @(negedge clk);
    hold_low(HOLD_COEF_AG_ACK);
    hold_low(HOLD_AG_PROGRESS);
    hold_low(HOLD_FMT_PROGRESS);
    pause_processing_checkers();
    pause_store_checker();
    report_drop(struck, 0);
    wait_job_start(slot);

    // Nibble 2's readout starts with the unit still held and no fault raised
    deadline = cycles + 2 * nibble_cycles();
    while (starts == 0 && cycles < deadline) begin
      @(posedge clk);
      if (`ULM_CLS.start === 1'b1) starts++;
      if (`ULM_JOB.done === 1'b1 || `ULM_AG_RCV.fault === 1'b1) begin
        test_errors++;
        $error("the held correction reported done or a fault before the class start");
        break;
      end
    end
    if (starts == 0) begin
      test_errors++;
      $error("no class start within %0d cycles", 2 * nibble_cycles());
    end

    // The start ends the correction as an illegal state of nibble 1
    clocks(TPL_FAULT_DELAY);
    if (`ULM_AG_RCV.fault !== 1'b1 || `ULM_AG_RCV.timeout !== 1'b0 || `ULM_AG_RCV.tag != struck.number % 4) begin
      test_errors++;
      $error("%0d cycles after the class start the afterglow unit shows fault %b, timeout %b, tag %0d, expected an illegal state of tag %0d",
             TPL_FAULT_DELAY, `ULM_AG_RCV.fault, `ULM_AG_RCV.timeout, `ULM_AG_RCV.tag, struck.number % 4);
    end
    crossings(4);
    waiting = env.last_finished;
    if (waiting.number != struck.number + 1) begin
      test_errors++;
      $error("nibble %0d finished at the class start, expected %0d", waiting.number, struck.number + 1);
    end
    @(negedge clk);
    release_hold(HOLD_FMT_PROGRESS);
    release_hold(HOLD_AG_PROGRESS);
    release_hold(HOLD_COEF_AG_ACK);
    report_drop(waiting, 0);
    fault_run_end(2);
    check_unit_fault(0, "class start during the held correction");
  endtask

  task automatic run_tpl_fault_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "tpl_flip_unused_series_window": tpl_flip_unused_series(TPL_SITE_WINDOW);
      "tpl_flip_unused_series_rotator": tpl_flip_unused_series(TPL_SITE_RING);
      "tpl_flip_used_series_window": tpl_flip_used_series(TPL_SITE_WINDOW);
      "tpl_flip_used_series_rotator": tpl_flip_used_series(TPL_SITE_RING);
      "tpl_class_ram_sbe": tpl_class_ram_error(0);
      "tpl_class_ram_dbe": tpl_class_ram_error(1);
      "tpl_slot_word_dbe": tpl_slot_word_dbe();
      "tpl_ag_held_into_readout": tpl_ag_held_into_readout();
      default: found = 0;
    endcase
  endtask
