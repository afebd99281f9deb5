  // NETLIST TESTS
  // Records checked at the ports only, with no fault hooks and no monitor inside the block.

`ifdef ULM_TMR_FLIPS
  `include "tmr_flips.svh"
`endif

  task automatic run_test(string name);
    env_ready = 1;
    if (name != "netlist_records" && name != "netlist_tmr_flips") begin
      test_errors++;
      $error("unknown netlist test %s", name);
      return;
    end
    if (!cfg.randomize() with {
      orbit_len == 80;
      nibble_size == 8;
      afterglow_k <= 16;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    $display("%s", cfg.describe());
    hardware_reset();
    if (name == "netlist_tmr_flips") tmr_flips();
    else run_records(2);
  endtask

  // SINGLE-COPY FLIPS OF THE TRIPLICATED REGISTERS
  // One flip-flop of one copy at a time is forced to its complement for one cycle, each flip-flop of
  // the list in turn, spread over one nibble. The flips end early in the second nibble, after the first
  // record has been sent. Both records must match the model, and every counter must stay where the
  // traffic puts it.
  int unsigned flip_spacing;  // crossings from one flip to the next, at least 4
  int unsigned flip_cases;
  int unsigned flip_cases_shown;
  longint unsigned event_sums[int];  // expected count of a traffic event, summed over the records
  bit summing;

  task automatic tmr_flips();
`ifdef ULM_TMR_FLIPS
    longint span;
    longint nibble_span = longint'(cfg.orbit_len) << cfg.nibble_size;
    longint start;
    longint first_record_cycle = -1;
    longint last_flip_cycle;
    int unsigned config_flips = 0;
    int unsigned copy_flips[3] = '{0, 0, 0};
    int unsigned last_nibble;

    flip_spacing = int'(nibble_span) / TMR_FLIPS;
    if (flip_spacing < 4) flip_spacing = 4;
    void'($value$plusargs("FLIP_SPACING=%d", flip_spacing));
    span = longint'(TMR_FLIPS) * flip_spacing;
    start = nibble_span + nibble_span / 8 - span;
    if (start < 64) start = 64;
    $display("flips: %0d over %0d registers, one every %0d crossings from crossing %0d of the run", TMR_FLIPS,
             TMR_REGISTERS, flip_spacing, start);

    configure();
    write_reg(REG_CLEAR, 32'h1);
    start_run();
    summing = 1;
    fork
      sum_traffic_events();
    join_none
    start += env.crossing;

    for (int unsigned index = 0; index < TMR_FLIPS; index++) begin
      logic was;
      logic [2:0] copies;
      longint flip_cycle;
      int unsigned copy = tmr_flip_copy(index);
      while (env.crossing < start + longint'(index) * flip_spacing) @(posedge clk);
      @(negedge clk);
      flip_cycle = cycles;
      tmr_flip_force(index, was);
      #0.1;
      copies = tmr_flip_copies(index);
      if (was !== 1'b0 && was !== 1'b1) flip_case(index, flip_cycle, "a known value before the flip", "x");
      else if (copies[copy] === copies[(copy+1)%3] || copies[(copy+1)%3] !== copies[(copy+2)%3]) begin
        flip_case(index, flip_cycle, $sformatf("copy %0d alone flipped", copy), $sformatf("copies 2..0 = %b", copies));
      end
      @(negedge clk);
      tmr_flip_release(index);
      #0.1;
      copies = tmr_flip_copies(index);
      if (copies !== 3'b000 && copies !== 3'b111) begin
        flip_case(index, flip_cycle, "three equal copies one cycle later", $sformatf("copies 2..0 = %b", copies));
      end
      if (tmr_flip_is_config(index)) config_flips++;
      copy_flips[copy]++;
      if (first_record_cycle < 0 && env.scoreboard.received != 0) first_record_cycle = cycles;
      last_flip_cycle = flip_cycle;
      if ((index + 1) % 100 == 0) $display("flips: %0d of %0d made by cycle %0d", index + 1, TMR_FLIPS, cycles);
    end
    last_nibble = int'(env.nibble_number);
    $display("flips made: %0d (copy 0: %0d, copy 1: %0d, copy 2: %0d, configuration: %0d), last in cycle %0d, nibble %0d",
             TMR_FLIPS, copy_flips[0], copy_flips[1], copy_flips[2], config_flips, last_flip_cycle, last_nibble);
    if (first_record_cycle < 0) begin
      test_errors++;
      $error("no record arrived while the flips ran");
    end else $display("first record arrived in cycle %0d, while the flips ran", first_record_cycle);

    // The nibble of the last flip is recorded too
    while (env.nibbles_finished < last_nibble + 1) @(posedge clk);
    stop_run();
    drain();
    summing = 0;
    $display("records checked: %0d received, %0d matched of %0d expected", env.scoreboard.received,
             env.scoreboard.matched, env.records_expected);
    if (env.scoreboard.matched != env.records_expected || env.scoreboard.received != env.scoreboard.matched ||
        env.scoreboard.matched < 2) begin
      test_errors++;
      $error("records: %0d received, %0d matched, %0d expected, at least 2 needed", env.scoreboard.received,
             env.scoreboard.matched, env.records_expected);
    end
    check_flip_counters(config_flips);
    if (flip_cases != 0) begin
      test_errors++;
      $error("%0d flips were not corrected", flip_cases);
    end
`else
    test_errors++;
    $error("the flip list of the netlist is not compiled in this build (define ULM_TMR_FLIPS)");
`endif
  endtask

`ifdef ULM_TMR_FLIPS
  function automatic void flip_case(int unsigned index, longint flip_cycle, string expected, string seen);
    flip_cases++;
    if (flip_cases_shown < 20) begin
      flip_cases_shown++;
      $display("FLIP_CASE register %s, cycle %0d: expected %s, seen %s", tmr_flip_name(index), flip_cycle,
               expected, seen);
    end
  endfunction

  // Excluded words and saturated averages are counted in every record's map, word 11
  task automatic sum_traffic_events();
    bit summed[int unsigned];
    event_sums[EV_EXCLUDED] = 0;
    event_sums[EV_SATURATED] = 0;
    while (summing) begin
      @(posedge clk);
      foreach (env.scoreboard.expected[number]) begin
        ulm_expected_record rec = env.scoreboard.expected[number];
        if (summed.exists(number) || rec.words.size() <= 11) continue;
        summed[number] = 1;
        if (rec.care[11] != '1) begin
          test_errors++;
          $error("record %0d: word 11 is not fully predicted, so the event counters cannot be checked", number);
        end
        event_sums[EV_EXCLUDED] += rec.words[11][15:0];
        event_sums[EV_SATURATED] += rec.words[11][31:16];
      end
    end
  endtask

  // Counters cleared before the run: only traffic events move, and each configuration flip is outvoted
  // in exactly one cycle
  task automatic check_flip_counters(int unsigned config_flips);
    bit [31:0] value;
    for (int code = 1; code < EM_CODES_USED; code++) begin
      longint unsigned expected = 0;
      if (code == EV_NIB_OPEN) expected = longint'(env.nibble_number + 1);
      else if (event_sums.exists(code)) expected = event_sums[code];
      read_reg(REG_EM_COUNTER + 10'(code), value);
      if (value != expected) begin
        test_errors++;
        $error("event counter %0d reads %0d after the flips, expected %0d", code, value, expected);
      end else if (value != 0) $display("event counter %0d: %0d as expected", code, value);
    end
    for (int index = 0; index <= RFC_BAD_ADDR; index++) begin
      read_reg(REG_RF_COUNTER + 10'(index), value);
      if (index == RFC_CFG_VOTE) begin
        $display("configuration copies outvoted in %0d cycles, %0d configuration flips", value, config_flips);
        if (value != config_flips) begin
          test_errors++;
          $error("RFC_CFG_VOTE reads %0d after %0d configuration flips", value, config_flips);
        end
      end else if (value != 0) begin
        test_errors++;
        $error("RF counter %0d reads %0d after the flips, expected 0", index, value);
      end
    end
  endtask
`endif
