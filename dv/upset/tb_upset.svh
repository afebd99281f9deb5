  // Single-bit upsets in the flip-flops of the block, judged record by record against the model.

`ifdef ULM_UPSET
  `include "upset_regs.svh"
`endif

  // CAMPAIGN STATE
  bit upset_active;  // records go to the campaign and the read-back line is not judged
  ulm_upset_check upset;
  longint upset_line_cycles;  // cycles with the read-back line driven during the campaign

  // One strike at a time: its register and bit, when it fell and the nibbles it may touch
  int unsigned strike_count;
  bit strike_open;
  int unsigned strike_reg;
  int unsigned strike_word;
  int unsigned strike_bit;
  int unsigned strike_unit;
  int unsigned strike_kind;
  longint strike_cycle;
  longint strike_nibble;
  longint struck_first;
  longint struck_last;
  bit strike_busy;
  int strike_outcome;
  bit strike_rule_only;  // a corrected value was covered by the reader rules alone
  bit strike_raw_moved;  // a raw value of a struck record differs
  string strike_why;
  bit strike_next_seen;
  bit strike_marked;  // a struck record became all invalid, so its nibble may have run one orbit long
  bit strike_unknown;  // the struck bit held an unknown value
  longint strike_line_start;
  int skip_adjust;  // nibbles the block dropped and the model did not, since the last record
  longint last_number;  // nibble of the last record received
  longint busy_window;
  word_q_t struck_words;  // the last struck record as received
  ulm_expected_record struck_expected;
  int unsigned later_matched;  // records after the struck ones that match the model

  always @(posedge clk) begin
    if (upset_active && rdbk_oe === 1'b1) upset_line_cycles <= upset_line_cycles + 1;
  end

  // STRAY STATE AFTER A STRUCK RECORD
  // Nibbles the model finished, kept so that their readouts can be predicted again
  ulm_nibble upset_nibbles[longint];
  ulm_upset_check::stray_case_t stray_cases[$];
  int stray_case;
  longint stray_nibble;
  bit stray_open;  // the first record after the struck ones may still pick another case

  ulm_nibble upset_last_seen;

  // A restart numbers the nibbles again, so the newest object of a number wins
  always @(posedge clk) begin
    if (upset_active && env.last_finished != null && env.last_finished != upset_last_seen) begin
      upset_last_seen = env.last_finished;
      upset_nibbles[env.last_finished.number] = env.last_finished;
      foreach (upset_nibbles[old]) if (old + 16 < env.last_finished.number) upset_nibbles.delete(old);
    end
  end

  // Make the struck nibble's stray update again from one case, then predict the nibbles after it again.
  // Returns the new record of `wanted`, if it is one of them.
  function automatic ulm_expected_record upset_restray(longint number, ulm_upset_check::stray_case_t chosen,
                                                      longint wanted);
    ulm_expected_record found = null;
    env.model.redo_stray_update(upset_nibbles[number], chosen.ports, chosen.poisoned, chosen.all_invalid,
                                chosen.skip);
    foreach (upset_nibbles[later]) begin
      ulm_expected_record rec;
      if (later <= number) continue;
      rec = env.model.finish_nibble(upset_nibbles[later]);
      if (rec == null) continue;
      if (later == wanted) found = rec;
      if (env.scoreboard.expected.exists(later)) env.scoreboard.expected[later] = rec;
    end
    return found;
  endfunction

  function automatic string stray_case_text(int index);
    ulm_upset_check::stray_case_t chosen = stray_cases[index];
    return $sformatf("case %0d of %0d: ports %02h, poisoned %08h, all invalid %0d, skipped %0d", index + 1,
                     stray_cases.size(), chosen.ports, chosen.poisoned, chosen.all_invalid, chosen.skip);
  endfunction

  function automatic void strike_note(int outcome, string why);
    if (outcome > strike_outcome) begin
      strike_outcome = outcome;
      strike_why = why;
    end else if (outcome == strike_outcome && strike_why == "") strike_why = why;
  endfunction

  // RECORDS DURING THE CAMPAIGN
  // Expected records stay in the scoreboard's table, which the campaign empties itself.
  function automatic longint oldest_owed();
    longint oldest = -1;
    foreach (env.scoreboard.expected[number]) begin
      if (!env.scoreboard.expected[number].optional && (oldest < 0 || number < oldest)) oldest = number;
    end
    return oldest;
  endfunction

  // Nibbles owed before `number` that never came: the block dropped them
  function automatic void upset_missing_before(longint number);
    int unsigned owed[$];
    foreach (env.scoreboard.expected[key]) begin
      if (key < number && !env.scoreboard.expected[key].optional) owed.push_back(key);
    end
    // A lost nibble that held a slot gives its header's skip count back, with one for itself
    foreach (owed[i]) begin
      longint key = owed[i];
      skip_adjust += 1 + int'(env.scoreboard.expected[key].words[5]);
      env.scoreboard.expected.delete(key);
      env.scoreboard.released++;
      if (strike_open && key >= struck_first && key <= struck_last) begin
        strike_note(upset.FLAGGED, $sformatf("nibble %0d dropped", key));
        if (!stray_open && upset_nibbles.exists(key)) begin
          ulm_upset_check::dropped_stray_cases(stray_cases);
          stray_case = 0;
          stray_nibble = key;
          stray_open = 1;
        end
      end else if (strike_open && key > struck_last) begin
        strike_note(upset.LATER, $sformatf("nibble %0d after the struck ones never came", key));
        strike_next_seen = 1;
      end else begin
        test_errors++;
        $error("nibble %0d never came and no strike was made before it", key);
      end
    end
  endfunction

  function automatic void upset_take_record();
    word_q_t words = env.sink.records.pop_front();
    longint number = words.size() >= 2 ? longint'(words[1]) : -1;
    ulm_expected_record rec;
    string why;
    bit rule_only;
    bit raw_moved;
    int outcome;
    bit later_good;

    env.scoreboard.received++;
    if (number < 0 || !env.scoreboard.expected.exists(number)) begin
      // A record of a nibble that the model dropped, or one whose number was struck
      longint owed = oldest_owed();
      if (number > last_number && number <= env.nibble_number && (owed < 0 || number < owed)) begin
        last_number = number;
        skip_adjust--;
        if (strike_open && number >= struck_first && number <= struck_last) begin
          strike_note(upset.FLAGGED, $sformatf("record %0d sent, which the model dropped", number));
        end else if (strike_open) begin
          strike_note(upset.LATER, $sformatf("record %0d sent, which the model dropped", number));
          strike_next_seen = 1;
        end else begin
          test_errors++;
          $error("record %0d sent, which the model dropped, and no strike made", number);
        end
        return;
      end
      if (owed < 0) begin
        if (strike_open) strike_note(upset.SILENT, $sformatf("record %0d with nothing owed", number));
        else begin
          test_errors++;
          $error("record %0d arrived with nothing owed and no strike made", number);
        end
        return;
      end
      number = owed;
    end
    upset_missing_before(number);
    // The model released the oldest owed map when this record started, which was a lost nibble's
    env.release_map(int'(number), "record start");
    env.scoreboard.released++;
    last_number = number;
    rec = env.scoreboard.expected[number];
    env.scoreboard.expected.delete(number);
    // The processing window is learnt from records that no strike touched
    if (!(strike_open && number >= struck_first && number <= struck_last) && env.nibble_end_cycle.exists(int'(number)) && env.nibble_end_cycle[int'(number)] > 0) begin
      longint latency = env.cycle - env.nibble_end_cycle[int'(number)];
      if (latency > busy_window && latency < nibble_cycles() / 2) busy_window = latency;
    end

    if (strike_open && number >= struck_first && number <= struck_last) begin
      outcome = upset.judge_struck(words, rec, skip_adjust, why, rule_only, raw_moved);
      struck_words = words;
      struck_expected = rec;
      if (outcome != upset.NONE) why = $sformatf("record %0d: %s", number, why);
      strike_rule_only |= rule_only;
      strike_raw_moved |= raw_moved;
      strike_note(outcome, why);
      if (words.size() > 7 && words[7][10] && !rec.words[7][10]) strike_marked = 1;

      // The stray state that the next nibbles start from follows the flags this record shows
      if (outcome != upset.NONE && upset_nibbles.exists(number)) begin
        ulm_upset_check::stray_cases(words, rec, cfg.group_enable, upset_nibbles[number].stray_mask_before,
                                     stray_cases);
        if (stray_cases.size() != 0) begin
          bit [31:0] mask_was = env.model.stray_mask;
          int unsigned count_was[TB_GROUPS] = env.model.stray_count;
          void'(upset_restray(number, stray_cases[0], -1));
          if (env.model.stray_mask != mask_was || env.model.stray_count != count_was) begin
            $display("UPSET_STRAY record %0d moves the stray state to mask %08h (was %08h) by %s", number,
                     env.model.stray_mask, mask_was, stray_case_text(0));
          end
          stray_case = 0;
          stray_nibble = number;
          stray_open = 1;
        end
      end
    end else begin
      later_good = upset.judge_later(words, rec, skip_adjust, strike_open && strike_marked, why);
      // Another reading of the struck record's flags may give the stray state this record shows
      while (!later_good && strike_open && stray_open && stray_case + 1 < stray_cases.size()) begin
        ulm_expected_record again;
        string other_why;
        stray_case++;
        again = upset_restray(stray_nibble, stray_cases[stray_case], number);
        if (again == null) continue;
        later_good = upset.judge_later(words, again, skip_adjust, strike_marked, other_why);
        if (later_good) rec = again;
      end
      if (strike_open && stray_open && stray_cases.size() > 1) begin
        $display("UPSET_STRAY record %0d after struck record %0d: %s, %s", number, stray_nibble,
                 later_good ? "matches" : "differs for every case, last", stray_case_text(stray_case));
      end
      stray_open = 0;
      if (later_good && strike_open && number > struck_last) later_matched++;
      if (!later_good) begin
        if (strike_open) $display("UPSET_LATER record %0d: %s", number, why);
        if (strike_open) strike_note(upset.LATER, $sformatf("record %0d: %s", number, why));
        else begin
          test_errors++;
          $error("record %0d differs with no strike made: %s", number, why);
        end
      end
    end
    if (strike_open && number > struck_last) strike_next_seen = 1;

    // A cut record's nibble, with the skip count its header carried, is counted in the next record
    if (ulm_upset_check::is_cut(words, rec)) skip_adjust = skip_adjust + int'(rec.words[5]) + 1;
    else skip_adjust = 0;
  endfunction

`ifdef ULM_UPSET
  // STRIKE CHOICE
  longint unsigned upset_bits_total;
  longint unsigned upset_bits_end[];  // running total of bits at the end of each register
  int unsigned draw_reg;
  int unsigned draw_word;
  int unsigned draw_bit;
  int unsigned draw_unit;
  int unsigned draw_kind;

  function automatic void upset_build_draw(string only_unit);
    /*verilator no_inline_task*/
    longint unsigned sum = 0;
    upset_bits_end = new[UPSET_REGS];
    for (int i = 0; i < UPSET_REGS; i++) begin
      int unsigned unit, kind, words, width;
      upset_reg_shape(i, unit, kind, words, width);
      if (upset_unit_compiled(unit) && (only_unit == "" || upset_unit_name(unit) == only_unit)) begin
        sum += width * (words == 0 ? 1 : words);
      end
      upset_bits_end[i] = sum;
    end
    upset_bits_total = sum;
  endfunction

  // Uniform over bits, or over registers and then over their bits
  function automatic void upset_draw(bit per_register, string only_unit);
    /*verilator no_inline_task*/
    int unsigned unit, kind, words, width;
    if (per_register) begin
      do begin
        draw_reg = $urandom_range(0, UPSET_REGS - 1);
        upset_reg_shape(draw_reg, unit, kind, words, width);
      end while (!upset_unit_compiled(unit) || only_unit != "" && upset_unit_name(unit) != only_unit);
      draw_word = words == 0 ? 0 : $urandom_range(0, words - 1);
      draw_bit = $urandom_range(0, width - 1);
    end else begin
      longint unsigned pick = {$urandom, $urandom} % upset_bits_total;
      longint unsigned offset;
      draw_reg = 0;
      while (upset_bits_end[draw_reg] <= pick) draw_reg++;
      offset = pick - (draw_reg == 0 ? 0 : upset_bits_end[draw_reg-1]);
      upset_reg_shape(draw_reg, unit, kind, words, width);
      draw_word = offset / width;
      draw_bit = offset % width;
    end
    draw_unit = unit;
    draw_kind = kind;
  endfunction

  function automatic string strike_name();
    /*verilator no_inline_task*/
    int unsigned unit, kind, words, width;
    string path;
    upset_reg_shape(strike_reg, unit, kind, words, width);
    path = upset_reg_path(strike_reg);
    if (words != 0) return $sformatf("%s[%0d][%0d]", path, strike_word, strike_bit);
    if (width == 1) return path;
    return $sformatf("%s[%0d]", path, strike_bit);
  endfunction

  // Crossings left in the nibble being counted, this one included
  function automatic longint crossings_left();
    return longint'((1 << env.dut_nibble_size) - 1 - env.orbit_in_nibble) * env.dut_orbit_len +
           (env.dut_orbit_len - 1 - env.bunch) + 1;
  endfunction

  // A delay line holds up to 63 crossings ahead, so a strike this close to the end may reach the next nibble
  localparam int LINE_REACH = 64 + 4;

  // STRIKE WRITE
  // The flip is made by a clocked process and not by the test process. On Verilator a design register
  // written from a process that waits on timing makes the logic behind it evaluate twice on every edge,
  // which halved the speed of the whole campaign.
  bit strike_request;
  longint strike_owed;

  always @(negedge clk) begin
    if (strike_request) begin
      strike_land();
      strike_request = 0;
    end
  end

  task automatic strike_now();
    /*verilator no_inline_task*/
    strike_owed = oldest_owed();
    strike_request = 1;
    wait (!strike_request);
  endtask

  function automatic void strike_land();
    strike_reg = draw_reg;
    strike_word = draw_word;
    strike_bit = draw_bit;
    strike_unit = draw_unit;
    strike_kind = draw_kind;
    upset.strike_in(upset_unit_name(strike_unit));
    strike_cycle = cycles;
    strike_nibble = env.nibble_number;
    struck_last = crossings_left() <= LINE_REACH ? strike_nibble + 1 : strike_nibble;
    struck_first = (strike_owed >= 0 && strike_owed < strike_nibble) ? strike_owed : strike_nibble;
    strike_outcome = upset.NONE;
    strike_why = "";
    strike_rule_only = 0;
    strike_raw_moved = 0;
    stray_cases.delete();
    stray_open = 0;
    strike_next_seen = 0;
    strike_marked = 0;
    strike_line_start = upset_line_cycles;
    strike_open = 1;
    strike_unknown = 0;
    case (upset_flip(strike_reg, strike_word, strike_bit))
      1: ;
      // A word never written since reset holds X in simulation and one value or the other in silicon
      2: strike_unknown = 1;
      default: begin
        test_errors++;
        $error("the flip of %s changed more or less than one bit", strike_name());
      end
    endcase
  endfunction

  task automatic strike_close();
    /*verilator no_inline_task*/
    string line = upset_line_cycles != strike_line_start ? " (read-back line driven)" : "";
    if (strike_unknown) line = {line, " (the bit held X)"};
    $display("UPSET_STRIKE %0d unit=%s class=%s reg=%s cycle=%0d nibble=%0d struck=%0d..%0d window=%s outcome=%s why=%s%s",
             strike_count, upset_unit_name(strike_unit), upset_class_name(strike_kind), strike_name(), strike_cycle,
             strike_nibble, struck_first, struck_last, strike_busy ? "busy" : "any",
             ulm_upset_check::outcome_name(strike_outcome), strike_why, line);
    upset.tally(strike_unit, strike_kind, strike_outcome, strike_rule_only, strike_raw_moved, strike_name());
    strike_open = 0;
    strike_count++;
  endtask

  // Fresh start after a strike that left a trace: reset, configure and run
  task automatic upset_restart();
    /*verilator no_inline_task*/
    hardware_reset();
    upset_active = 0;
    upset_nibbles.delete();
    upset_last_seen = env.last_finished;
    env.scoreboard.expected.delete();
    env.readout.expected.delete();
    skip_adjust = 0;
    last_number = -1;
    configure();
    start_run();
    upset_active = 1;
  endtask

  // TEMPLATES
  // Drawn from a seed of their own, so that the other draws of a seed stay as they were. Groups 0, 8, 16
  // and 24 are always enabled and take templates 0 to 3, so that every series and class carries values.
  function automatic void upset_templates();
    int draw_seed = int'(seed) * 7919 + 29;
    cfg.template_defaults();
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      for (int k = 1; k <= int'(cfg.afterglow_k); k++) begin
        cfg.set_h(t, k, 16'($dist_uniform(draw_seed, 0, 4000) >> (k > 8 ? 4 : 0)));
      end
      cfg.template_amplitude[t] = real'($dist_uniform(draw_seed, 0, 200)) / 1000.0;
      cfg.template_decay[t] = real'($dist_uniform(draw_seed, 200, 800)) / 1000.0;
      cfg.template_length[t] = $dist_uniform(draw_seed, 1, 16);

      // Distinct taps where K leaves any, compared again from the start after each change
      for (int other = 0; other < t && cfg.afterglow_k != 0; other++) begin
        bit equal = 1;
        for (int k = 1; k <= int'(cfg.afterglow_k); k++) if (cfg.h_of(t, k) != cfg.h_of(other, k)) equal = 0;
        if (equal) begin
          cfg.set_h(t, 1, cfg.h_of(t, 1) + 16'd1);
          other = -1;
        end
      end
    end
    foreach (cfg.template_sel[g]) cfg.template_sel[g] = 2'($dist_uniform(draw_seed, 0, 3));
    for (int t = 0; t < TB_TEMPLATES; t++) cfg.template_sel[8 * t] = 2'(t);
  endfunction

  // SCAN STEPS
  // Sent between strikes only. A step that acted inside a struck nibble would end it early, and a strike
  // near its end could then reach a nibble that the judge takes as clean.
  int unsigned upset_steps_sent;
  int unsigned upset_steps_flipped;

  task automatic upset_step();
    /*verilator no_inline_task*/
    ulm_frame frame;
    bit flip = $urandom_range(0, 3) == 0;
    int unsigned acted = env.steps_acted;
    longint deadline;
    frame = ulm_frame::scan_step(16'($urandom), flip ? $urandom_range(0, 31) : -1);
    frame.free_position = 1;
    wait_commands();

    // A flipped frame starts right after the BCR, so that its guard ends before the next one
    if (flip) while (env.bunch != cfg.bc_offset % env.dut_orbit_len) @(posedge clk);
    else frame.not_before = env.crossing + $urandom_range(0, env.dut_orbit_len << env.dut_nibble_size);
    env.commands.push(frame);
    wait_sent(frame, "step frame", (env.dut_orbit_len << env.dut_nibble_size) + 2 * env.dut_orbit_len);
    upset_steps_sent++;
    if (flip) begin
      upset_steps_flipped++;
      crossings(IDLE_GUARD + 2);
      return;
    end

    // A step that would reopen a held tag waits for its record
    deadline = cycles + 4 * nibble_cycles() + 20 * env.sink.long_stall_cycles + 200_000;
    while (env.steps_acted == acted && cycles < deadline) @(posedge clk);
    if (env.steps_acted == acted) begin
      test_errors++;
      $error("the step sent in crossing %0d did not act in the model", frame.last_crossing);
    end
  endtask

  // CAMPAIGN
  task automatic upset_campaign();
    /*verilator no_inline_task*/
    int unsigned strikes;
    int unsigned busy_permille;
    string draw;
    string only_unit;
    string fail_on;
    string reset_after;
    int unsigned stall_permille;
    int unsigned failing = 0;
    longint next_nibble;
    longint unsigned nibble_length;
    string units[$];
    string classes[$];
    bit scan;

    if (!$value$plusargs("UPSET_STRIKES=%d", strikes)) strikes = 10;
    if (!$value$plusargs("UPSET_SCAN=%d", scan)) scan = 0;
    if (!$value$plusargs("UPSET_BUSY_PERMILLE=%d", busy_permille)) busy_permille = 300;
    if (!$value$plusargs("UPSET_DRAW=%s", draw)) draw = "bit";
    if (!$value$plusargs("UPSET_UNIT=%s", only_unit)) only_unit = "";
    if (!$value$plusargs("UPSET_FAIL_ON=%s", fail_on)) fail_on = "silent,later,hang";
    if (!$value$plusargs("UPSET_RESET=%s", reset_after)) reset_after = "effect";
    for (int u = 0; u < UPSET_UNITS; u++) units.push_back(upset_unit_name(u));
    for (int c = 0; c < UPSET_CLASSES; c++) classes.push_back(upset_class_name(c));
    upset = new(units, classes);
    upset_build_draw(only_unit);
    if (upset_bits_total == 0) begin
      test_errors++;
      $error("no register of unit '%s' in the upset table", only_unit);
      return;
    end

    // Full traffic on the shortest orbit, the sink stalling up to 90% with long stalls. A strike costs two
    // or three nibbles, so the orbit is kept at its minimum to fit the campaign into its time.
    if (!cfg.randomize() with {
      orbit_len == TB_MIN_ORBIT;
      nibble_size == 8;
      afterglow_k dist {[0 : 16] :/ 1, [17 : 127] :/ 1, 128 :/ 2};
      stray_strikes inside {[0 : 3]};
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
      return;
    end
    // Both sections are always on, so their flip-flops and RAMs take part in every strike
    cfg.randomize_aux();
    cfg.sec_aux = 1;
    cfg.sec_bkg = 1;
    upset_templates();

    // Scan mode at n = 4 reaches the step number, the scan flags and the scan events
    if (scan) begin
      cfg.scan_mode = 1;
      cfg.nibble_size = 4;
    end
    stall_permille = $urandom_range(0, 900);
    env.sink.stall_permille = stall_permille;
    env.sink.long_stall_permille = 1;
    env.sink.long_stall_cycles = 4000;
    env.digitizer.rate_permille = $urandom_range(0, 110);
    nibble_length = nibble_cycles();
    busy_window = nibble_length / 8;
    $display("%s", cfg.describe());
    upset.empty = new[cfg.fill.size()];
    foreach (cfg.fill[b]) upset.empty[b] = !cfg.fill[b];
    $display("upset campaign: %0d strikes, %0d registers, %0d bits%s, draw %s, %0d permille in the processing window, sink stalls %0d permille, hit rate %0d permille, failing on %s",
             strikes, UPSET_REGS, upset_bits_total, only_unit == "" ? "" : {" of ", only_unit}, draw, busy_permille,
             stall_permille, env.digitizer.rate_permille, fail_on);
    $display("upset campaign: scan mode %s, templates %08h_%08h", scan ? "on" : "off", cfg.template_select_word(1),
             cfg.template_select_word(0));

    // Checkers inside the block see the upsets too: they are off, and the records are judged instead
    $assertoff(0, dut);
    hardware_reset();
    configure();
    start_run();
    upset_active = 1;
    last_number = -1;
    next_nibble = env.nibble_number;

    for (int made = 0; made < int'(strikes); made++) begin
      longint offset;
      longint deadline;
      watchdog_cycles = cycles + 10 * nibble_length + 1_000_000;
      if (scan && $urandom_range(0, 3) != 0) begin
        watchdog_cycles += 6 * nibble_length + 20 * env.sink.long_stall_cycles;
        upset_step();
        next_nibble = env.nibble_number;
      end

      // In the window in which the previous nibble is processed and sent, or anywhere in what is left
      // of the nibble being counted, once the record after the last struck nibble has come
      upset_draw(draw == "register", only_unit);
      strike_busy = $urandom_range(0, 999) < busy_permille;
      if (strike_busy) begin
        while (!(env.run && env.nibble_number >= next_nibble + 1)) @(posedge clk);
        offset = {$urandom} % (busy_window + 1);
      end else begin
        while (!(env.run && env.nibble_number >= next_nibble)) @(posedge clk);
        offset = {$urandom} % (crossings_left() * TB_CYCLES_PER_XING - TB_CYCLES_PER_XING + 1);
      end
      clocks(int'(offset));

      // Records up to here belong to the previous strike
      if (strike_open) strike_close();
      strike_now();

      // Wait for the first record after the struck nibbles, or give up on a hang
      deadline = cycles + 4 * nibble_length + 20 * env.sink.long_stall_cycles + 200_000;
      while (!strike_next_seen && cycles < deadline) @(posedge clk);
      if (!strike_next_seen) strike_note(upset.HANG, $sformatf("no record after nibble %0d within %0d cycles",
                                                              struck_last, deadline - strike_cycle));

      // Records until the next strike are charged to this one
      next_nibble = env.nibble_number;
      if (strike_outcome == upset.HANG || strike_outcome == upset.LATER ||
          strike_outcome != upset.NONE && reset_after == "effect") begin
        strike_close();
        upset_restart();
        next_nibble = env.nibble_number;
      end
      env.readout.expected.delete();
    end
    if (strike_open) begin
      while (!(env.run && env.nibble_number >= next_nibble + 1)) @(posedge clk);
      strike_close();
    end

    upset_active = 0;
    if (scan) begin
      $display("upset campaign: %0d steps sent, %0d of them flipped, %0d acted, %0d nibbles opened in scan mode, %0d frames flushed in scan mode",
               upset_steps_sent, upset_steps_flipped, env.steps_acted, env.scan_opens, env.scan_flushes);
    end
    $display("upset campaign: %0d strikes, %0d records, read-back line driven in %0d cycles", strike_count,
             env.scoreboard.received, upset_line_cycles);
    upset.report();
    for (int o = upset.NONE; o < upset.OUTCOMES; o++) begin
      if (fail_on.len() != 0 && has_word(fail_on, ulm_upset_check::outcome_name(o))) failing += upset.total(o);
    end
    if (failing != 0) begin
      test_errors++;
      $display("upset campaign: %0d strikes with an outcome in '%s'", failing, fail_on);
    end
  endtask
`else
  task automatic upset_campaign();
    test_errors++;
    $error("the upset table is not compiled in this build (define ULM_UPSET)");
  endtask
`endif

  // Every test named upset_campaign or upset_campaign_<anything> runs the campaign
  task automatic upset_or_unknown(string name);
    if (name.substr(0, 13) == "upset_campaign") upset_campaign();
    else begin
      test_errors++;
      $error("unknown test %s", name);
    end
  endtask

  // Whether a comma-separated list holds a word
  function automatic bit has_word(string list, string word);
    int start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (list.substr(start, i - 1) == word) return 1;
        start = i + 1;
      end
    end
    return 0;
  endfunction
