class ulm_env;

  ulm_cfg cfg;
  ulm_model model;
  ulm_digitizer digitizer;
  ulm_cmd_source commands;
  ulm_cmd_decoder decoder;
  ulm_rdbk_monitor rdbk;
  ulm_axi_sink sink;
  ulm_rdo_monitor readout;
  ulm_scoreboard scoreboard;
  ulm_coverage coverage;

  // STROBE
  int unsigned phase;
  int unsigned crossing_cycles = TB_CYCLES_PER_XING;
  int unsigned stretch_next;  // extra cycles in the next crossing only
  int unsigned shorten_left;  // crossings of eleven cycles still to come
  bit strobe_left_out;  // the next crossing starts without its strobe
  bit drive;  // first cycle of a crossing, where the inputs change
  bit strobe;
  int unsigned locking;  // strobes still to come before crossing 0
  longint cycle;

  // RELOCK SAMPLES
  // In a late relock the block samples ahead of the strobe, so these crossings take the inputs driven
  // in the crossing before.
  longint lag_first = -1;
  longint lag_last = -1;
  bit last_cmd_bit;  // command bit driven in the crossing before

  // LOCAL COUNTERS AS THE BLOCK SHOULD KEEP THEM
  longint crossing = -1;
  int unsigned bunch;
  int unsigned next_bunch;
  int unsigned orbit;
  int unsigned dut_orbit_len;
  int unsigned dut_nibble_size;
  bit dut_sec_aux;  // RECORD_SECTIONS bit 0 as the block holds it
  bit dut_sec_bkg;  // RECORD_SECTIONS bit 1
  bit [31:0] held_value[bit [9:0]];  // masks and coefficient words whose value the block is known to hold
  bit run;
  bit run_enable;  // accepted CONTROL bit 0
  bit pending_ecr;
  bit pending_nibble_start;
  bit pending_soft_reset;
  int unsigned orbit_in_nibble;
  longint nibble_number = -1;
  ulm_nibble current;
  ulm_nibble last_finished;
  int unsigned skip_count;
  longint refill_done[TB_PORTS];
  bit adopt_next_bcr;  // the next BCR follows an anomaly and is adopted wherever it falls
  int jump_to = -1;  // bunch of the next crossing after an adopted BCR
  bit marked_orbit_start;  // the next orbit start follows a marked crossing: no boundary, no command
  bit selftest_running;

  // SCAN MODE
  bit dut_scan_mode;  // SCAN_CONTROL bit 0 as the block holds it
  bit [STEP_W-1:0] step_number;
  bit step_uncertain;
  bit pending_step;
  bit [STEP_W-1:0] pending_step_number;
  bit cmd_sample;  // command bit sampled in this crossing
  int unsigned steps_ignored;  // with scan mode off, or acting outside a run
  int unsigned steps_acted;
  int unsigned step_boundaries;  // steps that abandoned a nibble at its boundary
  longint step_act_crossing = -1;  // orbit start where the last step acted
  int unsigned scan_opens;
  int unsigned uncertain_events;
  int unsigned scan_flushes;  // flushes in scan mode, in or outside a run

  // SOFT RESET
  // A record whose first word is on the stream by phase 7 of the orbit-start crossing where the soft
  // reset acts goes out whole. The slots of the other records held then are freed at the end of that
  // cycle, once the sink has seen it.
  localparam int SEND_LAST_PHASE = 7;
  bit soft_reset_open;  // the last soft reset still has to settle its records
  int unsigned reset_slots[$];  // records held in a slot when it acted, oldest first
  longint reset_nibble;  // first nibble opened after it
  longint reset_cycle;  // its phase-0 cycle
  bit reset_on_stream;
  longint maybe_record = -1;  // oldest record whose slot it may still free
  int unsigned soft_resets_acted;
  int unsigned records_freed;
  int unsigned records_kept;  // waiting when it acted, started by the cut-off
  int unsigned close_races;  // freed, with the stream busy until four cycles before it acted or later

  // STREAM
  bit stream_active;
  longint stream_start_cycle = -1;  // first word of the latest record presented
  longint stream_end_cycle = -1;  // CRC word of the latest record accepted
  int start_gap = -1;  // cycles from a CRC word to the first word of a record that waited for it

  // HELD ERROR MAPS
  // The map of a nibble is held from its end until its record starts, the nibble is dropped or a soft
  // reset frees it.
  localparam int RELEASE_LAST_PHASE = 8;
  localparam int REOPEN_LAST_PHASE = 10;
  longint held_map[4];  // nibble whose map holds the tag, or -1
  int unsigned tag_waits;  // orbit starts at which the pending commands waited for a tag
  bit orbit_start_deferred;  // decided at the end of phase 8
  longint reopen_nibble = -1;  // held map whose tag the last boundary opened
  ulm_nibble reopen_by;  // the nibble that boundary opened

  // MERGED MAPS
  // The events of the nibbles that reopened a held map reach the held record up to its hand-over, ten
  // cycles before its first word. The model follows an event to within a few crossings, so a word that
  // changed within MERGE_WINDOW cycles of the hand-over, or that holds readout events still on their way,
  // is not compared.
  localparam int HANDOVER_CYCLES = 10;
  localparam int MERGE_WINDOW = 48;
  localparam int READOUT_TAIL = 1000;  // cycles from the last readout crossing to its last event
  ulm_map_merge merges[4];  // held maps that a boundary reopened
  ulm_map_merge settling[$];  // released on their record's start, waiting for the window to pass
  int unsigned reopenings;
  int unsigned merged_records;
  int unsigned merge_words_open;  // map words left out of a compare by the window

  // STRUCK HISTOGRAM WORDS
  // A word struck by a test raises its event when it is next read, in a normal crossing or at the
  // readout. A discard restart overwrites it unread.
  int unsigned struck_bunch[$];
  bit struck_double[$];
  bit struck_poisoned[$];
  int unsigned hist_sbe_events;
  int unsigned hist_dbe_events;
  int unsigned hist_poison_events;

  // Cycle at which each nibble ended
  longint nibble_end_cycle[int unsigned];
  ulm_nibble finished_nibbles[$];  // the latest, for the maps they hold
  int unsigned nibbles_finished;
  int unsigned nibbles_dropped;
  int unsigned records_expected;
  int unsigned port_tag_events;  // run crossings with a tag error on any port

  // Error map bits that the tests cannot predict
  bit [31:0] map_care_default[REC_MAP_WORDS];

  // TEMPLATES
  // The afterglow unit reads the templates of a correction while the block's ag_reload is high, and a
  // template word written then is refused. The test bench copies that level here every cycle.
  bit ag_reload;
  longint reload_nibble = -1;  // last finished nibble when the latest reload began
  longint reload_start = -1;  // crossings where the latest reload began and ended
  longint reload_end = -1;
  int unsigned reloads;
  int unsigned recorrections;  // template words that reached a correction not yet started
  int unsigned template_writes_refused;  // also in writes_refused
  int unsigned bunches_by_classes[TB_TEMPLATES + 1];  // bunches of expected records by classes in use

  // Refused writes to check
  int unsigned writes_refused;
  int unsigned values_refused;  // NIBBLE_SIZE or AFTERGLOW_K out of range, also in writes_refused
  int unsigned bad_accesses;  // unmapped or read-only addresses
  int unsigned runs_refused;
  int unsigned selftests_refused;

  // Raw mu of every bunch word received, for the statistics test
  bit collect_raw;
  int unsigned stat_raw[$];
  bit keep_records;
  word_q_t kept[$];

  // Drive values
  bit cmd_bit;
  int unsigned errors;

  function new(ulm_cfg settings);
    cfg = settings;
    model = new(cfg);
    model.store_used = 1;
    digitizer = new(cfg);
    commands = new(cfg);
    decoder = new();
    rdbk = new();
    sink = new();
    readout = new();
    scoreboard = new();
    coverage = new();
    foreach (map_care_default[i]) map_care_default[i] = '1;
    hw_reset();
  endfunction

  // HARDWARE RESET
  function void hw_reset();
    crossing = -1;
    locking = 2;
    lag_first = -1;
    lag_last = -1;
    port_tag_events = 0;
    bunch = 0;
    next_bunch = 0;
    orbit = 0;
    dut_orbit_len = TB_NUM_SLOTS;
    dut_nibble_size = 8;
    dut_sec_aux = 0;
    dut_sec_bkg = 0;
    dut_scan_mode = 0;
    step_number = '0;
    step_uncertain = 0;
    pending_step = 0;
    clear_scan_counts();
    decoder.reset();
    run = 0;
    run_enable = 0;
    pending_ecr = 0;
    pending_nibble_start = 0;
    pending_soft_reset = 0;
    nibble_number = -1;
    current = null;
    skip_count = 0;
    selftest_running = 0;
    soft_reset_open = 0;
    maybe_record = -1;
    stream_active = 0;
    release_maps();
    settling.delete();
    orbit_start_deferred = 0;
    reopen_nibble = -1;
    struck_bunch.delete();
    struck_double.delete();
    struck_poisoned.delete();
    clear_hist_events();
    commands.pending.delete();
    commands.current = null;
    commands.bcr_enable = 0;
    commands.busy_until = -1;
    rdbk.reads.delete();
    rdbk.chip_id = cfg.chip_id;
    sink.cut();
    readout.flush();
    scoreboard.forget_all();
    scoreboard.claims = 0;
    scoreboard.released = 0;
    scoreboard.last_number = -1;
    scoreboard.reset_accounting();
    adopt_next_bcr = 0;
    jump_to = -1;
    marked_orbit_start = 0;
    cmd_bit = 0;
    model.reset_state();
    model.reset_front_end();
    model.clear_coefficients();
    model.reset_selection();
    ag_reload = 0;
    reload_nibble = -1;
    reload_start = -1;
    reload_end = -1;
    template_writes_refused = 0;
    for (int p = 0; p < TB_PORTS; p++) refill_done[p] = 0;
    cfg.port_delay_live_reset();
    held_reset_values();
  endfunction

  // ONE CLOCK EDGE
  // Called at every rising edge with the outputs seen in the cycle that ends there.
  function void tick(bit rdbk_oe, bit rdbk_out);
    watch_stream();
    cycle++;
    if (phase + 1 >= crossing_cycles) begin
      if (crossing >= 0) rdbk.sample(crossing, rdbk_oe, rdbk_out);
      phase = 0;
      drive = 1;
      strobe = !strobe_left_out;
      strobe_left_out = 0;
      crossing_cycles = TB_CYCLES_PER_XING + stretch_next;
      stretch_next = 0;
      if (shorten_left != 0) begin
        crossing_cycles = TB_CYCLES_PER_XING - 1;
        shorten_left--;
      end
      if (locking != 0) begin
        locking--;
        if (locking == 0) crossing_step();
      end else crossing_step();
    end else begin
      phase++;
      drive = 0;
      strobe = 0;
    end
  endfunction

  // Called first at every edge, while `cycle` and `phase` still name the cycle that ends there
  function void watch_stream();
    bit now = sink.on_stream();
    if (now && !stream_active) begin
      int unsigned numbers[$];
      if (stream_end_cycle >= 0 && cycle - stream_end_cycle <= 64) begin
        start_gap = int'(cycle - stream_end_cycle);
        $display("model: a record started %0d cycles after the CRC word of the one before", start_gap);
      end
      stream_start_cycle = cycle;
      scoreboard.slot_records(numbers);
      if (numbers.size() != 0) release_map(numbers[0], "record start", 1);
    end
    if (sink.took_last) stream_end_cycle = cycle;
    stream_active = now;
    if (soft_reset_open && phase == SEND_LAST_PHASE) settle_soft_reset();
    if (orbit_start_deferred && phase == RELEASE_LAST_PHASE) begin
      orbit_start_deferred = 0;
      crossing_rest();
    end
    if (reopen_nibble >= 0 && phase == REOPEN_LAST_PHASE) check_reopening();
    if (settling.size() != 0) settle_merges();
  endfunction

  // ONE CROSSING
  // The port words and the command bit are driven at the strobe whatever the orbit start decides
  function void crossing_step();
    crossing++;
    bunch = next_bunch;
    last_cmd_bit = cmd_bit;
    cmd_bit = commands.next_bit(crossing, bunch, dut_orbit_len);
    cmd_sample = cmd_bit;
    digitizer.generate_crossing(crossing, bunch, dut_orbit_len);
    if (crossing >= lag_first && crossing <= lag_last) begin
      cmd_sample = last_cmd_bit;
      digitizer.sample_previous(crossing);
    end
    note_merges();

    // A held tag released by phase 8 of the orbit-start crossing lets the pending commands act there
    if (bunch == 0 && crossing != 0 && orbit_start_waits_for_release()) begin
      orbit_start_deferred = 1;
      return;
    end
    crossing_rest();
  endfunction

  // Orbit start, frames ended in this crossing, and the context crossing out of the delay lines
  function void crossing_rest();
    bit [TB_HIT_W-1:0] hits[TB_PORTS];
    bit [TB_TAG_W-1:0] tag[TB_PORTS];
    bit parity[TB_PORTS];
    int unsigned counts[TB_GROUPS];
    bit [TB_PORTS-1:0] error_now;
    bit [TB_PORTS-1:0] parity_fail;
    bit [TB_PORTS-1:0] tag_fail;
    int unsigned le_count[TB_BINS];
    bit [TB_COINC-1:0] coinc;
    int unsigned oot_count;
    bit first_of_nibble;

    if (bunch == 0 && crossing != 0) orbit_start();
    first_of_nibble = run && bunch == 0 && orbit_in_nibble == 0;
    if (struck_bunch.size() != 0) read_struck_words();
    decode_sample();
    foreach (commands.finished[i]) frame_done(commands.finished[i]);

    for (int p = 0; p < TB_PORTS; p++) begin
      if (crossing < refill_done[p]) begin
        model.port_error[p] = 1;
        model.port_eligible[p] = 0;
      end else model.port_eligible[p] = 1;
    end
    digitizer.context_data(crossing, hits, tag, parity);
    model.front_end(bunch, first_of_nibble, hits, tag, parity, counts, error_now, parity_fail, tag_fail,
                    le_count, coinc, oot_count);
    if (run && current != null) begin
      current.crossings++;
      current.port_flags |= error_now;
      current.port_errors |= parity_fail | tag_fail;
      current.port_tag_errors |= tag_fail;
      if (tag_fail != 0) port_tag_events++;
      for (int g = 0; g < TB_GROUPS; g++) current.add(bunch, g, counts[g]);
      current.add_aux(bunch, le_count, coinc, oot_count);
      current.add_bkg(model.group_oot);
      coverage.sample_aux(le_count, coinc, oot_count);
    end

    next_bunch = (bunch + 1 >= ((dut_orbit_len < TB_NUM_SLOTS) ? dut_orbit_len : TB_NUM_SLOTS)) ? 0 : bunch + 1;
    if (jump_to >= 0) begin
      next_bunch = jump_to;
      jump_to = -1;
    end
  endfunction

  // ORBIT START
  function void orbit_start();
    bit boundary = 0;
    orbit++;
    // An orbit start after a marked crossing counts as an orbit of the nibble but never ends it, and no
    // command acts there. Where it would have been the boundary, the nibble goes on for one orbit more.
    if (marked_orbit_start) begin
      marked_orbit_start = 0;
      if (run && orbit_in_nibble + 1 < (1 << dut_nibble_size)) orbit_in_nibble++;
      return;
    end
    if (run) begin
      orbit_in_nibble++;
      boundary = orbit_in_nibble == (1 << dut_nibble_size);
      if (boundary && !pending_step) begin
        finish_nibble();
        open_nibble(0);
        if (held_map[tag_of(nibble_number)] >= 0) begin
          reopen_nibble = held_map[tag_of(nibble_number)];
          reopen_by = current;
        end
        return;
      end
    end

    // A step at a boundary abandons the ended nibble and never waits. Elsewhere a nibble start, step or
    // run enable that would reopen a held tag waits with every pending command.
    if (!boundary && reopens_held_tag()) begin
      tag_waits++;
      $display("model: orbit start in crossing %0d, the map of nibble %0d holds tag %0d, pending commands wait",
               crossing, held_map[tag_of(nibble_number + 1)], tag_of(nibble_number + 1));
      return;
    end

    // Commands waiting for an orbit start outside a restart orbit
    if (pending_step) step_acts(boundary);
    if (pending_ecr) orbit = 0;
    pending_ecr = 0;
    if (pending_soft_reset) soft_reset();
    if (!run && run_enable || pending_soft_reset) step_number = '0;
    if (pending_step) step_number = pending_step_number;
    if (run && !run_enable) begin
      run = 0;
      if (current != null) scoreboard.note_fate(current.number, FATE_ABANDON);
      current = null;
    end else if (!run && run_enable) begin
      run = 1;
      model.reset_state();
      open_nibble(1);
    end else if (run && (pending_nibble_start || pending_soft_reset || pending_step)) begin
      open_nibble(1);
    end
    if (boundary && current != null && held_map[tag_of(nibble_number)] >= 0) begin
      reopen_nibble = held_map[tag_of(nibble_number)];
      reopen_by = current;
    end
    pending_nibble_start = 0;
    pending_soft_reset = 0;
    pending_step = 0;
  endfunction

  // SCAN STEPS
  // Coverage codes of the other commands acting with a step: ECR, soft reset, nibble start, run start
  // and run stop in bits 0 to 4
  function void step_acts(bit boundary);
    int unsigned others = 0;
    if (pending_ecr) others |= 1;
    if (pending_soft_reset) others |= 2;
    if (pending_nibble_start) others |= 4;
    if (!run && run_enable) others |= 8;
    if (run && !run_enable) others |= 16;
    steps_acted++;
    step_act_crossing = crossing;
    if (boundary) step_boundaries++;
    // The run is stopped after this orbit start, so the next run start clears the step's number.
    if (!run_enable) steps_ignored++;
    coverage.sample_step_acts(boundary, others);
    $display("model: step %0d acts at the orbit start in crossing %0d%s, nibble %0d %s", pending_step_number,
             crossing, boundary ? " (boundary)" : "", nibble_number, run ? "abandoned" : "outside a run");
  endfunction

  // Coverage code of the crossing where a step's last bit falls
  function int step_position();
    int unsigned last_orbit = (1 << dut_nibble_size) - 1;
    int unsigned length = (dut_orbit_len < TB_NUM_SLOTS) ? dut_orbit_len : TB_NUM_SLOTS;
    if (!run) return 0;
    if (orbit_in_nibble == 0) return 1;
    if (orbit_in_nibble == last_orbit && bunch == length - 1) return 4;
    if (orbit_in_nibble == last_orbit) return 3;
    return 2;
  endfunction

  function void decode_sample();
    case (decoder.sample(cmd_sample))
      DECODE_FRAME: if (decoder.done_opcode == OPC_STEP) step_received(decoder.done_step);
      DECODE_FLUSH: begin
        if (dut_scan_mode) begin
          step_uncertain = 1;
          scan_flushes++;
          if (run && current != null) begin
            uncertain_events++;
            current.scan_word[SCAN_UNCERTAIN_BIT] = 1;
            current.uncertain_event = 1;
          end
          $display("model: frame flushed in crossing %0d (RF counter %0d) in scan mode, step uncertain%s",
                   crossing, decoder.flush_counter, run ? $sformatf(", nibble %0d", nibble_number) : "");
        end
      end
      default: ;
    endcase
  endfunction

  function void step_received(bit [STEP_W-1:0] number);
    if (!dut_scan_mode) begin
      steps_ignored++;
      coverage.sample_step_position(5);
      return;
    end
    step_uncertain = 0;
    pending_step = 1;
    pending_step_number = number;
    coverage.sample_step_position(step_position());
  endfunction

  function bit [31:0] scan_word_now();
    if (!dut_scan_mode) return '0;
    return {1'b1, step_uncertain, 14'b0, step_number};
  endfunction

  // SCAN_STATUS: the running nibble's word, or outside a run the word the next nibble would take.
  // With scan mode off outside a run it still shows the last step number.
  function bit [31:0] scan_status();
    if (run && current != null) return current.scan_word;
    return {dut_scan_mode, step_uncertain, 14'b0, step_number};
  endfunction

  function void clear_scan_counts();
    steps_ignored = 0;
    scan_opens = 0;
    uncertain_events = 0;
  endfunction

  // HELD ERROR MAPS
  function bit orbit_start_waits_for_release();
    if (marked_orbit_start || run && orbit_in_nibble + 1 == (1 << dut_nibble_size)) return 0;
    return reopens_held_tag();
  endfunction

  function bit reopens_held_tag();
    bit opens = run_enable && !pending_soft_reset && (!run || pending_nibble_start || pending_step);
    return opens && held_map[tag_of(nibble_number + 1)] >= 0;
  endfunction

  static function int tag_of(longint number);
    return int'(number & 3);
  endfunction

  function void release_map(int unsigned number, string why, bit record_start = 0);
    int tag = tag_of(number);
    if (held_map[tag] != longint'(number)) return;
    held_map[tag] = -1;
    $display("model: the map of nibble %0d is released in cycle %0d (%s)", number, cycle, why);
    if (merges[tag] != null && merges[tag].held.number == number) release_merge(merges[tag], record_start);
    merges[tag] = null;
  endfunction

  // A soft reset frees the held maps, and the nibbles that reopened them are abandoned
  function void release_maps();
    foreach (held_map[tag]) begin
      held_map[tag] = -1;
      merges[tag] = null;
    end
  endfunction

  // MERGED MAPS
  // A boundary that opens a held tag keeps the map unless the held record starts by phase 10
  function void check_reopening();
    int tag = tag_of(reopen_nibble);
    if (held_map[tag] == reopen_nibble && reopen_by != null && reopen_by == current) begin
      if (merges[tag] == null) begin
        merges[tag] = new();
        merges[tag].held = held_nibble(reopen_nibble);
      end
      if (merges[tag].held == null) begin
        errors++;
        $error("model: nibble %0d holds tag %0d but is not known", reopen_nibble, tag);
        merges[tag] = null;
      end else begin
        merges[tag].reopeners.push_back(reopen_by);
        merges[tag].note(cycle, merge_sum(merges[tag]));
        reopenings++;
        coverage.sample_backpressure(3);
        $display("model: nibble %0d reopens the held map of nibble %0d in crossing %0d", reopen_by.number,
                 reopen_nibble, crossing);
      end
    end
    reopen_nibble = -1;
    reopen_by = null;
  endfunction

  function ulm_nibble held_nibble(longint number);
    if (last_finished != null && longint'(last_finished.number) == number) return last_finished;
    foreach (finished_nibbles[i]) if (longint'(finished_nibbles[i].number) == number) return finished_nibbles[i];
    return null;
  endfunction

  // Events of the nibbles that reopened the map, as far as they have reached it by now
  function ulm_error_map merge_sum(ulm_map_merge merge);
    ulm_error_map sum = new();
    foreach (merge.reopeners[i]) begin
      ulm_nibble nib = merge.reopeners[i];
      ulm_error_map part;
      if (nib.finish_cycle >= 0 && cycle >= nib.finish_cycle + readout_cycles(nib)) part = nib.own.copy();
      else begin
        part = model.own_map(nib, 0);
        if (nib.finish_cycle >= 0) begin
          foreach (part.in_flight[w]) part.in_flight[w] = w != 0 && w != 1 && w != 6;
        end
      end
      foreach (part.in_flight[w]) if (cycle < nib.pending_until[w]) part.in_flight[w] = 1;
      sum.add(part);
    end
    return sum;
  endfunction

  static function longint readout_cycles(ulm_nibble nib);
    return longint'(nib.orbit_len) * TB_CYCLES_PER_XING + READOUT_TAIL;
  endfunction

  function void note_merges();
    foreach (merges[tag]) if (merges[tag] != null) merges[tag].note(cycle, merge_sum(merges[tag]));
    foreach (settling[i]) settling[i].note(cycle, merge_sum(settling[i]));
  endfunction

  // The map goes on as that of the last nibble that reopened it, with every event gathered so far
  function void release_merge(ulm_map_merge merge, bit record_start);
    ulm_nibble last = merge.reopeners[$];
    ulm_error_map held_map_now = model.record_map(merge.held);
    last.inherited = held_map_now.copy();
    for (int i = 0; i + 1 < merge.reopeners.size(); i++) begin
      ulm_nibble earlier = merge.reopeners[i];
      last.inherited.add(earlier.own != null ? earlier.own : model.own_map(earlier, 0));
    end
    if (last.finish_cycle >= 0 && scoreboard.expected.exists(last.number)) begin
      ulm_error_map map = model.record_map(last);
      model.apply_map(scoreboard.expected[last.number], map, model.record_scan(last, map));
    end
    $display("model: nibble %0d takes over the map of nibble %0d, reopened by %0d nibbles", last.number,
             merge.held.number, merge.reopeners.size());
    if (!record_start) return;
    merge.handover = cycle - HANDOVER_CYCLES;
    merge.note(cycle, merge_sum(merge));
    settling.push_back(merge);
  endfunction

  // The held record carries the events gathered by its hand-over. A word that changed inside the
  // window around it, or whose readout events were on their way, is left out of the compare.
  function void settle_merges();
    for (int i = 0; i < settling.size(); i++) begin
      ulm_map_merge merge = settling[i];
      ulm_error_map reached;
      ulm_error_map map;
      int unsigned number = merge.held.number;
      int unsigned open = 0;
      string words_open = "";
      if (cycle < merge.handover + MERGE_WINDOW) continue;
      reached = merge.sum_at(merge.handover - MERGE_WINDOW).copy();
      foreach (merge.cycles[k]) begin
        if (merge.cycles[k] <= merge.handover - MERGE_WINDOW) continue;
        foreach (reached.words[w]) begin
          if (merge.sums[k].words[w] != reached.words[w] || merge.sums[k].care[w] != reached.care[w] ||
              merge.sums[k].in_flight[w]) reached.care[w] = '0;
        end
        if (merge.sums[k].uncertain != reached.uncertain) reached.uncertain_care = 0;
      end
      foreach (reached.words[w]) begin
        if (reached.in_flight[w]) reached.care[w] = '0;
        if (reached.care[w] != '1) begin
          open++;
          words_open = $sformatf("%s %0d", words_open, REC_MAP_FIRST + w);
        end
      end
      merge_words_open += open;
      map = model.record_map(merge.held);
      map.add(reached);
      if (scoreboard.expected.exists(number)) begin
        model.apply_map(scoreboard.expected[number], map, model.record_scan(merge.held, map));
        merged_records++;
        $display("model: record %0d carries the events of %0d reopening nibbles up to cycle %0d, map words not compared:%s",
                 number, merge.reopeners.size(), merge.handover, open == 0 ? " none" : words_open);
      end else if (scoreboard.fate.exists(number) && scoreboard.fate[number] == FATE_RECORD) begin
        errors++;
        $error("model: record %0d ended ahead of the settling of its merged map", number);
      end
      settling.delete(i);
      i--;
    end
  endfunction

  function void open_nibble(bit discard);
    if (current != null) scoreboard.note_fate(current.number, FATE_ABANDON);
    nibble_number++;
    orbit_in_nibble = 0;
    current = new(int'(nibble_number), orbit, dut_orbit_len, dut_nibble_size);
    foreach (map_care_default[i]) current.map_care[i] = map_care_default[i];
    current.first_crossing = crossing;
    current.discard_restart = discard;
    current.scan_word = scan_word_now();
    if (dut_scan_mode) scan_opens++;
    nibble_end_cycle[int'(nibble_number)] = -1;
  endfunction

  // The processing path returns to idle and the skip count is cleared. The records held in a slot are
  // settled at the cut-off cycle.
  function void soft_reset();
    coverage.sample_soft_reset(scoreboard.busy_slots(), sink.on_stream(), skip_count != 0, run);
    model.reset_state();
    skip_count = 0;
    soft_resets_acted++;
    release_maps();

    // The words of the restart orbit's last crossing are still in the histogram pipeline, which returns
    // to idle with the rest of the processing path. The nibble read out loses its slot at the same time.
    if (readout.active != null) readout.active.readout_cut = 1;
    scoreboard.slot_records(reset_slots);
    reset_cycle = cycle;
    reset_on_stream = sink.on_stream();
    reset_nibble = longint'(nibble_number) + 1;
    maybe_record = reset_slots.size() != 0 ? longint'(reset_slots[0]) : -1;
    soft_reset_open = 1;
    $display("model: soft reset in crossing %0d, %0d slots busy, %0s record on the stream", crossing,
             scoreboard.busy_slots(), reset_on_stream ? "a" : "no");
  endfunction

  // End of the cut-off cycle: a record that went out or is on the stream now is kept
  function void settle_soft_reset();
    longint youngest = -1;
    soft_reset_open = 0;
    maybe_record = -1;
    foreach (reset_slots[i]) begin
      int unsigned number = reset_slots[i];
      bit sent = !scoreboard.expected.exists(number) || (sink.on_stream() && oldest_owed(number));
      if (sent) begin
        youngest = number;
        if (i != 0 || !reset_on_stream) begin
          records_kept++;
          $display("model: record %0d started in phase %0d of the soft reset crossing and is kept", number,
                   stream_start_cycle - reset_cycle);
        end
      end else free_record(number);
    end

    // Drops after the youngest record kept were in the skip counter or in a freed header
    scoreboard.clear_drops(youngest, reset_nibble);
  endfunction

  function bit oldest_owed(int unsigned number);
    foreach (scoreboard.expected[key]) begin
      if (key < number && !scoreboard.expected[key].optional) return 0;
    end
    return 1;
  endfunction

  function void free_record(int unsigned number);
    scoreboard.free_slot(number);
    records_freed++;
    if (stream_end_cycle >= reset_cycle - 4) close_races++;
    $display("model: the soft reset frees the slot of nibble %0d (stream idle since phase %0d)", number,
             stream_end_cycle - reset_cycle);
  endfunction

  // STRUCK HISTOGRAM WORDS
  function void strike_hist_word(int unsigned word_bunch, bit double);
    struck_bunch.push_back(word_bunch);
    struck_double.push_back(double);
    struck_poisoned.push_back(0);
  endfunction

  function void clear_hist_events();
    hist_sbe_events = 0;
    hist_dbe_events = 0;
    hist_poison_events = 0;
  endfunction

  // Called in every run crossing. A corrected word of a normal crossing is charged to the running
  // nibble; the errors that a readout finds were charged when the word was struck.
  function void read_struck_words();
    bit restart;
    if (!run || current == null) return;
    restart = orbit_in_nibble == 0;
    for (int i = 0; i < struck_bunch.size(); i++) begin
      if (struck_bunch[i] != bunch) continue;

      // a poisoned word is written back valid and waits for the readout
      if (!restart && struck_double[i]) begin
        if (!struck_poisoned[i]) hist_poison_events++;
        struck_poisoned[i] = 1;
        continue;
      end
      if (!restart) begin
        hist_sbe_events++;
        current.hist_sbe++;
      end else if (!current.discard_restart && struck_double[i]) hist_dbe_events++;
      else if (!current.discard_restart) hist_sbe_events++;
      struck_bunch.delete(i);
      struck_double.delete(i);
      struck_poisoned.delete(i);
      i--;
    end
  endfunction

  // The nibble is complete: its readout starts now
  function void finish_nibble();
    ulm_expected_record rec;
    if (current.crossings != current.orbit_len << current.nibble_size && !current.short_orbit) begin
      errors++;
      $error("model: nibble %0d counted %0d crossings", current.number, current.crossings);
    end
    nibble_end_cycle[current.number] = cycle;
    current.finish_cycle = cycle;
    finished_nibbles.push_back(current);
    if (finished_nibbles.size() > 16) void'(finished_nibbles.pop_front());
    current.sec_aux = dut_sec_aux;
    current.sec_bkg = dut_sec_bkg;
    readout.expected.push_back(current);
    nibbles_finished++;
    if (scoreboard.busy_slots() >= 2) begin
      current.dropped = 1;
      scoreboard.note_fate(current.number, FATE_DROP);
      nibbles_dropped++;
      if (skip_count != 32'hFFFF_FFFF) skip_count++;
      coverage.sample_record(3, sink.stall_permille, dut_nibble_size, cfg.afterglow_k);
    end else begin
      coverage.sample_record(scoreboard.busy_slots(), sink.stall_permille, dut_nibble_size, cfg.afterglow_k);
      coverage.sample_scan_word(current.scan_word);
      held_map[tag_of(current.number)] = current.number;
      scoreboard.claims++;
      scoreboard.note_fate(current.number, FATE_RECORD);
      current.skip_count = skip_count;
      skip_count = 0;
    end
    rec = model.finish_nibble(current);
    if (rec != null) begin
      scoreboard.add(rec);
      records_expected++;
      for (int b = 0; b < int'(current.orbit_len); b++) begin
        coverage.sample_classes(model.classes_at(b));
        bunches_by_classes[model.classes_at(b)]++;
      end
    end
    last_finished = current;
    current = null;
  endfunction

  // FAULTS REPORTED BY A DIRECTED TEST
  // The nibble in processing is dropped and counted in the next claim's skip count. A fault of the
  // mu unit during the readout also cancels that readout's stray update.
  function void processing_drop(ulm_nibble nib, bit mu_fault);
    if (!scoreboard.expected.exists(nib.number)) begin
      errors++;
      $error("model: nibble %0d has no record to drop", nib.number);
      return;
    end
    scoreboard.expected.delete(nib.number);
    scoreboard.released++;
    scoreboard.note_fate(nib.number, FATE_DROP);
    release_map(nib.number, "processing fault");
    nib.dropped = 1;
    records_expected--;
    nibbles_dropped++;
    count_lost_header(nib);
    if (mu_fault) model.undo_stray_update(nib);
  endfunction

  // The record being sent ends early; the nibble counts as dropped
  function void sender_fault(ulm_nibble nib);
    if (!scoreboard.expected.exists(nib.number)) begin
      errors++;
      $error("model: nibble %0d has no record being sent", nib.number);
      return;
    end
    nib.ends_early = 1;
    scoreboard.expected[nib.number].ends_early = 1;
    scoreboard.note_fate(nib.number, FATE_DROP);
    nibbles_dropped++;
    count_lost_header(nib);
  endfunction

  // The sink never sees the lost header, so its skip count comes back with one more for the nibble
  function void count_lost_header(ulm_nibble nib);
    longint total = longint'(skip_count) + nib.skip_count + 1;
    skip_count = total > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(total);
  endfunction

  // Predict the record of the last finished nibble again after a test reported a fault in it
  function void repredict(ulm_nibble nib);
    ulm_expected_record rec;
    if (nib != last_finished || nib.dropped) begin
      errors++;
      $error("model: nibble %0d can no longer be predicted again", nib.number);
      return;
    end
    model.undo_stray_update(nib);
    rec = model.finish_nibble(nib);
    scoreboard.add(rec);
  endfunction

  // TEMPLATE RELOADS
  function void note_ag_reload(bit level);
    if (level && !ag_reload) begin
      reloads++;
      reload_start = crossing;
      if (last_finished != null) reload_nibble = last_finished.number;
    end else if (!level && ag_reload) reload_end = crossing;
    ag_reload = level;
  endfunction

  // A template word written after a readout started and before its correction took the templates acts
  // on that nibble. Its record is predicted again from the class values it already has.
  function void template_written();
    ulm_nibble nib = last_finished;
    if (nib == null || nib.dropped || reload_nibble == longint'(nib.number)) return;
    if (!scoreboard.expected.exists(nib.number)) return;
    model.take_templates();
    model.correct(nib.orbit_len, cfg.afterglow_k);
    scoreboard.add(model.build_record(nib));
    recorrections++;
    $display("model: nibble %0d corrected again with the template word written in crossing %0d", nib.number,
             crossing);
  endfunction

  // FRAME EFFECTS
  function void frame_done(ulm_frame frame);
    coverage.sample_frame(frame);
    case (frame.kind)
      FRAME_FAST: begin
        case (frame.opcode)
          OPC_BCR: if (adopt_next_bcr) adopt_bcr();
          OPC_ECR: pending_ecr = 1;
          OPC_SOFT_RESET: pending_soft_reset = 1;
          OPC_NIBBLE_START: pending_nibble_start = 1;
          default: ;
        endcase
      end
      FRAME_WRITE: begin
        if (frame.chip_id == cfg.chip_id) held_value.delete(frame.addr);
        if (frame.chip_id == cfg.chip_id && !writable(frame.addr)) begin
          bad_accesses++;
          coverage.sample_refusal(RFC_BAD_ADDR, 6);
        end else if (frame.chip_id == cfg.chip_id) apply_write(frame.addr, frame.data);
      end
      FRAME_READ: begin
        if (frame.chip_id == cfg.chip_id && !frame.refused && !mapped(frame.addr)) begin
          bad_accesses++;
          coverage.sample_refusal(RFC_BAD_ADDR, 7);
        end
        rdbk.expect_read(frame);
      end
      default: ;
    endcase
  endfunction

  // An adopted BCR in this crossing sets the next bunch to the offset; a move is a jump
  function void adopt_bcr();
    int unsigned length = (dut_orbit_len < TB_NUM_SLOTS) ? dut_orbit_len : TB_NUM_SLOTS;
    int unsigned target = cfg.bc_offset % length;
    adopt_next_bcr = 0;
    if ((bunch + 1) % length == target) return;
    jump_to = int'(target);
    if (target == 0 && run) marked_orbit_start = 1;
    if (run && current != null) begin
      if (!current.nib_bad && !current.strobe_flag) current.jump_pos = {20'(orbit_in_nibble), 12'(bunch)};
      current.nib_bad = 1;
      current.bcr_flags[0] = 1;
      current.short_orbit = 1;
    end
  endfunction

  // ADDRESS MAP
  static function bit mapped(bit [9:0] addr);
    if (addr <= REG_SCAN_STATUS) return 1;
    if (addr == REG_SCAN_CONTROL || addr == REG_TEMPLATE_SELECT0 || addr == REG_TEMPLATE_SELECT1) return 1;
    if (addr >= REG_COEF_HT1 && addr < REG_COEF_HT3 + 64) return 1;
    if (addr >= REG_ORBIT_LEN && addr <= REG_OOT_WINDOW + 1) return 1;
    if (addr >= REG_CHAN_MASK && addr < REG_CHAN_MASK + 4) return 1;
    if (addr >= REG_GROUP_MASK && addr < REG_GROUP_MASK + 16) return 1;
    if (addr >= REG_RF_COUNTER && addr < REG_RF_COUNTER + 16) return 1;
    if (addr >= REG_EM_COUNTER && addr < REG_EM_COUNTER + 64) return 1;
    if (addr >= REG_COEF_H && addr < REG_COEF_GAIN + 16) return 1;
    return addr >= REG_COEF_FILL && addr < REG_COEF_FILL + TB_NUM_SLOTS / 32;
  endfunction

  static function bit writable(bit [9:0] addr);
    if (addr == REG_ID || addr == REG_STATUS || addr == REG_SELFTEST_RESULT || addr == REG_SCAN_STATUS) return 0;
    if (addr >= REG_RF_COUNTER && addr < REG_EM_COUNTER + 64) return 0;
    return mapped(addr);
  endfunction

  function bit idle();
    return !run && !run_enable && scoreboard.busy_slots() == 0 && !selftest_running;
  endfunction

  static function bit template_word(bit [9:0] addr);
    return addr >= REG_COEF_HT1 && addr < REG_COEF_HT3 + 64;
  endfunction

  // The selection and templates 1 to 3 are taken as snapshots by the units, so they are written at
  // any time, except a template word during the afterglow unit's reload or a self-test.
  function void apply_write(bit [9:0] addr, bit [31:0] data);
    bit any_time = addr == REG_TEMPLATE_SELECT0 || addr == REG_TEMPLATE_SELECT1 || template_word(addr);
    bit config_address = addr >= REG_ORBIT_LEN && addr < REG_RF_COUNTER || addr >= REG_COEF_H;
    if (config_address && !any_time && !idle()) begin
      writes_refused++;
      coverage.sample_refusal(RFC_WRITE_REFUSED, 1);
      return;
    end
    if (template_word(addr) && (ag_reload || selftest_running)) begin
      writes_refused++;
      template_writes_refused++;
      coverage.sample_refusal(RFC_WRITE_REFUSED, 1);
      $display("model: template word %03h written in crossing %0d during a %s, refused", addr, crossing,
               selftest_running ? "self-test" : "reload");
      return;
    end
    case (addr)
      REG_TEMPLATE_SELECT0, REG_TEMPLATE_SELECT1: model.write_selection(addr, data);
      REG_CONTROL: begin
        if (data[0] && (dut_orbit_len < TB_MIN_ORBIT || dut_orbit_len > TB_NUM_SLOTS || selftest_running)) begin
          runs_refused++;
          run_enable = 0;
          coverage.sample_refusal(RFC_RUN_REFUSED, selftest_running ? 5 : dut_orbit_len < TB_MIN_ORBIT ? 3 : 4);
        end else run_enable = data[0];
      end
      REG_SELFTEST: begin
        if (data[0] && !idle()) begin
          selftests_refused++;
          coverage.sample_refusal(RFC_SELFTEST_REFUSED);
        end else if (data[0]) selftest_running = 1;
      end
      REG_ORBIT_LEN: dut_orbit_len = data[12:0];
      REG_RECORD_SECTIONS: begin
        dut_sec_aux = data[SECTION_AUX];
        dut_sec_bkg = data[SECTION_BKG];
      end
      REG_NIBBLE_SIZE: begin
        if (data[3:0] < NSIZE_SCAN_MIN || data[3:0] > NSIZE_MAX || data[3:0] < NSIZE_MIN && !dut_scan_mode) begin
          value_refused();
          coverage.sample_scan_refusal(0, int'(data[3:0]));
        end else dut_nibble_size = data[3:0];
      end
      REG_SCAN_CONTROL: begin
        if (!data[0] && dut_nibble_size < NSIZE_MIN) begin
          value_refused();
          coverage.sample_scan_refusal(1, int'(dut_nibble_size));
        end else begin
          dut_scan_mode = data[0];
          if (!data[0]) begin
            step_uncertain = 0;
            pending_step = 0;
          end
        end
      end
      REG_CLEAR: begin
        if (data[0]) begin
          clear_scan_counts();
          clear_hist_events();
          port_tag_events = 0;
          decoder.clear_counts();
        end
      end
      REG_AFTERGLOW_K: if (data[7:0] > TB_MAX_K) value_refused();
      REG_PORT_DELAY, REG_PORT_DELAY + 1: begin
        for (int k = 0; k < 4; k++) begin
          int unsigned p = 4 * (addr - REG_PORT_DELAY) + k;
          if (data[8*k+:6] != cfg.port_delay_live[p]) begin
            cfg.port_delay_live[p] = data[8*k+:6];
            refill_done[p] = crossing + 1 + data[8*k+:6];
          end
        end
      end
      default: begin
        if (addr >= REG_COEF_H) model.write_coefficient(addr, data);
        if (template_word(addr)) template_written();
      end
    endcase
  endfunction

  function void value_refused();
    writes_refused++;
    values_refused++;
    coverage.sample_refusal(RFC_WRITE_REFUSED, 2);
  endfunction

  // The test saw STATUS end the self-test: every RAM is zero and every port in error as after a delay
  // change
  function void selftest_finished();
    selftest_running = 0;
    model.clear_coefficients();
    held_coefficients_cleared();
    for (int p = 0; p < TB_PORTS; p++) begin
      model.port_error[p] = 1;
      refill_done[p] = crossing + 1 + cfg.port_delay_live[p];
    end
  endfunction

  // SETUP FRAMES
  function void push_write(bit [9:0] addr, bit [31:0] data);
    commands.push(ulm_frame::write(cfg.chip_id, addr, data));
  endfunction

  // HELD VALUES
  // A configuration write costs about 700 cycles on the command line, and after a hardware reset or a
  // self-test most coefficient words and masks still hold the value that a test writes. Such a write is
  // left out until a write frame for the address has been sent or while one waits.
  function void held_reset_values();
    held_value.delete();
    for (int i = 0; i < 4; i++) held_value[REG_CHAN_MASK + 10'(i)] = '1;
    for (int i = 0; i < 16; i++) held_value[REG_GROUP_MASK + 10'(i)] = (i % 2 == 0) ? 32'h00F0_000F : 32'hF000_0F00;
    held_value[REG_TEMPLATE_SELECT0] = '0;
    held_value[REG_TEMPLATE_SELECT1] = '0;
    held_coefficients_cleared();
  endfunction

  function void held_coefficients_cleared();
    for (int i = 0; i < 64; i++) held_value[REG_COEF_H + 10'(i)] = '0;
    for (int i = 0; i < 16; i++) held_value[REG_COEF_GAIN + 10'(i)] = '0;
    for (int i = 0; i < TB_NUM_SLOTS / 32; i++) held_value[REG_COEF_FILL + 10'(i)] = '0;
    for (int i = 0; i < 3 * 64; i++) held_value[REG_COEF_HT1 + 10'(i)] = '0;
  endfunction

  function bit write_pending(bit [9:0] addr);
    if (commands.current != null && commands.current.kind == FRAME_WRITE && commands.current.addr == addr) return 1;
    foreach (commands.pending[i]) begin
      if (commands.pending[i].kind == FRAME_WRITE && commands.pending[i].addr == addr) return 1;
    end
    return 0;
  endfunction

  function void push_config_write(bit [9:0] addr, bit [31:0] data);
    if (held_value.exists(addr) && held_value[addr] == data && !write_pending(addr)) return;
    push_write(addr, data);
  endfunction

  function void push_config(bit coefficients = 1);
    bit [31:0] word;
    cfg.apply_scan_nibble();
    push_write(REG_ORBIT_LEN, cfg.orbit_len);
    push_write(REG_BC_OFFSET, cfg.bc_offset);
    push_nibble_size(cfg.nibble_size, cfg.scan_mode);
    push_write(REG_AFTERGLOW_K, cfg.afterglow_k);
    push_write(REG_STRAY, {10'b0, 6'(cfg.stray_min_clean), 4'b0, 4'(cfg.stray_strikes), cfg.stray_frac});
    push_write(REG_GROUP_ENABLE, cfg.group_enable);
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 4; k++) word[8*k+:8] = {2'b0, cfg.port_delay[4*i+k]};
      push_write(REG_PORT_DELAY + i, word);
      for (int k = 0; k < 4; k++) word[8*k+:8] = {2'b0, cfg.le_last[4*i+k], cfg.le_first[4*i+k]};
      push_write(REG_LE_WINDOW + i, word);
    end
    if (!cfg.aux_at_reset() || dut_sec_aux || dut_sec_bkg) push_aux_config();
    for (int i = 0; i < 4; i++) push_config_write(REG_CHAN_MASK + i, {cfg.chan_mask[2*i+1], cfg.chan_mask[2*i]});
    for (int i = 0; i < 16; i++) push_config_write(REG_GROUP_MASK + i, {cfg.group_mask[2*i+1], cfg.group_mask[2*i]});
    push_template_select();
    if (coefficients) push_coefficients();
  endfunction

  function void push_template_select();
    push_config_write(REG_TEMPLATE_SELECT0, cfg.template_select_word(0));
    push_config_write(REG_TEMPLATE_SELECT1, cfg.template_select_word(1));
  endfunction

  function void push_template(int unsigned template_index);
    for (int i = 0; i < 64; i++) begin
      push_config_write(template_base(template_index) + 10'(i),
                        {cfg.h_of(template_index, 2 * i + 2), cfg.h_of(template_index, 2 * i + 1)});
    end
  endfunction

  // Scan mode is set before n goes below 8 and cleared after n is back at 8 or more, so neither write
  // is refused. SCAN_CONTROL is left alone while scan mode stays off.
  function void push_nibble_size(int unsigned size, bit scan);
    if (scan && !dut_scan_mode) push_write(REG_SCAN_CONTROL, 32'h1);
    push_write(REG_NIBBLE_SIZE, size);
    if (!scan && dut_scan_mode) push_write(REG_SCAN_CONTROL, 32'h0);
  endfunction

  // Written only when a setting differs from reset, so that the tests without the section keep their stimulus
  function void push_aux_config();
    bit [31:0] word;
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 4; k++) word[8*k+:8] = {2'b0, cfg.oot_last[4*i+k], cfg.oot_first[4*i+k]};
      push_write(REG_OOT_WINDOW + i, word);
      push_write(REG_COINC_PAIR + i, {3'b0, cfg.coinc_b[2*i+1], 3'b0, cfg.coinc_a[2*i+1],
                                      3'b0, cfg.coinc_b[2*i], 3'b0, cfg.coinc_a[2*i]});
    end
    push_write(REG_LE_SCAN_PORTS, {24'b0, cfg.le_scan_ports});
    push_write(REG_RECORD_SECTIONS, cfg.sections());
  endfunction

  function void push_coefficients();
    for (int i = 0; i < 64; i++) push_config_write(REG_COEF_H + i, {cfg.h[2*i+2], cfg.h[2*i+1]});
    for (int i = 0; i < 16; i++) push_config_write(REG_COEF_GAIN + i, {cfg.gain[2*i+1], cfg.gain[2*i]});
    for (int i = 0; i < TB_NUM_SLOTS / 32; i++) begin
      bit [31:0] word = '0;
      for (int j = 0; j < 32; j++) if (32 * i + j < int'(cfg.orbit_len)) word[j] = cfg.fill[32*i+j];
      push_config_write(REG_COEF_FILL + i, word);
    end
    for (int t = 1; t < TB_TEMPLATES; t++) push_template(t);
  endfunction

  // RECORDS
  function void record_taken();
    word_q_t words = sink.records.pop_front();
    scoreboard.check(words);
    if (keep_records) kept.push_back(words);
    if (collect_raw && words.size() > REC_HEADER_WORDS) begin
      int unsigned length = words[3][12:0];
      for (int b = 0; b < int'(length); b++) stat_raw.push_back(words[REC_HEADER_WORDS+b][15:0]);
    end
    if (words.size() > REC_HEADER_WORDS && words[0][SECTION_AUX]) begin
      int unsigned length = words[3][12:0];
      int unsigned first = REC_HEADER_WORDS + length + (length + 31) / 32 + 2 * TB_GROUPS;
      if (words.size() == ulm_model::record_length(length, 1, words[0][SECTION_BKG])) begin
        for (int b = 0; b < int'(length); b++) coverage.sample_aux_status(int'(words[first+8*b+7][31:30]));
      end
    end
  endfunction

  function int unsigned total_errors();
    return errors + scoreboard.errors + readout.mismatches + rdbk.errors;
  endfunction

endclass
