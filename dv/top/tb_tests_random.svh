  // RANDOM REGRESSION

  localparam longint LONGEST_STALL = 400_000;  // cycles, to keep the drain short

  // Fault kinds and positions, as the coverage report names them
  localparam int FK_PORT_PARITY = 0;
  localparam int FK_PORT_TAG = 1;
  localparam int FK_BCR_EARLY = 2;
  localparam int FK_BCR_LATE = 3;
  localparam int FK_BCR_MISSING = 4;
  localparam int FK_STROBE_EARLY = 5;
  localparam int FK_STROBE_LATE = 6;
  localparam int FK_HIST_SBE = 7;
  localparam int FK_HIST_DBE = 8;
  localparam int FK_COEF = 9;
  localparam int FK_COMMAND = 10;
  localparam int FK_SLOT = 11;
  localparam int FK_KINDS = 12;

  // Event codes the register header does not name
  localparam bit [9:0] EVENT_SLOT_SBE = 14;
  localparam bit [9:0] EVENT_SLOT_DBE = 15;

  localparam int FP_FIRST_CROSSING = 0;
  localparam int FP_RESTART_ORBIT = 1;
  localparam int FP_MIDDLE = 2;
  localparam int FP_LAST_ORBIT = 3;
  localparam int FP_LAST_CROSSING = 4;

  int unsigned random_faults[FK_KINDS];
  int unsigned command_flips;
  int unsigned reads_refused_sent;
  int unsigned soft_resets_sent;
  int unsigned held_soft_resets;
  int unsigned holds_done;
  bit soft_reset_focus;  // the command mix of the soft_reset_busy tests
  longint fault_nibble = -1;  // last nibble charged with a fault
  longint port_fault_crossing[TB_PORTS];
  longint bcr_quiet_until = -1;  // first crossing at which a BCR fault may be planned
  int unsigned slot_sbe_done;
  int unsigned slot_dbe_done;

  // BACKPRESSURE COVERAGE
  int unsigned seen_drops;

  always @(posedge clk) begin
    if (env_ready && env != null) begin
      if (env.nibbles_dropped > seen_drops && env.sink.hold) env.coverage.sample_backpressure(2);
      seen_drops = env.nibbles_dropped;
    end
  end

  // A read that may fail without failing the test; used for coverage only
  task automatic peek_reg(bit [9:0] addr, output bit [31:0] value, output bit ok);
    /*verilator no_inline_task*/
    ulm_frame frame = ulm_frame::read(cfg.chip_id, addr);
    longint start = env.crossing;
    ok = 0;
    value = '0;
    env.commands.push(frame);
    while (!frame.sent && env.crossing < start + 400) @(posedge clk);
    if (!frame.sent || frame.refused) return;
    while (!frame.readback_done && env.crossing < frame.last_crossing + RDBK_DELAY + RDBK_BITS + 2) begin
      @(posedge clk);
    end
    ok = frame.readback_done;
    value = frame.readback;
  endtask

  // Every event counter read once at the end of a top-level test
  task automatic sample_event_counters();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit ok;
    int unsigned read_ok = 0;
    if (env.crossing < 0 || !rst_n || !env.commands.idle() || errors() != 0) return;
    for (int code = 1; code < EM_CODES_USED; code++) begin
      peek_reg(REG_EM_COUNTER + 10'(code), value, ok);
      if (!ok) continue;
      read_ok++;
      if (value != 0) begin
        env.coverage.sample_event(code);
        $display("event counter %0d: %0d", code, value);
      end
    end
    $display("event counters read for coverage: %0d of %0d", read_ok, EM_CODES_USED - 1);
  endtask

  // POSITION OF A CROSSING IN ITS NIBBLE
  function automatic longint nibble_end_crossing();
    return env.current.first_crossing + (longint'(env.current.orbit_len) << env.current.nibble_size);
  endfunction

  function automatic int position_of(longint target, longint first, int unsigned length, int unsigned size);
    longint offset = target - first;
    longint span = longint'(length) << size;
    if (offset == 0) return FP_FIRST_CROSSING;
    if (offset == span - 1) return FP_LAST_CROSSING;
    if (offset < length) return FP_RESTART_ORBIT;
    if (offset >= span - length) return FP_LAST_ORBIT;
    return FP_MIDDLE;
  endfunction

  function automatic void count_fault(int kind, int position);
    random_faults[kind]++;
    env.coverage.sample_fault_at(kind, position);
    $display("fault %0d at position %0d of nibble %0d (now crossing %0d, bunch %0d, orbit %0d of nibble %0d)", kind,
             position, fault_nibble, env.crossing, env.bunch, env.orbit_in_nibble, env.nibble_number);
  endfunction

  // A sweep asks for one position; -1 leaves it to the seed
  int wanted_position = -1;
  int wanted_kind = -1;
  int port_case[5] = '{0, 3, 4, 2, 1};
  int orbit_case[5] = '{3, 0, 2, 1, 3};
  int coef_case[5] = '{0, 2, 4, 3, 1};

  function automatic bit position_wanted(int position);
    return wanted_position < 0 || position == wanted_position;
  endfunction

  function automatic bit fault_allowed(longint nibble);
    return env.run && env.run_enable && env.current != null && nibble > fault_nibble;
  endfunction

  // SETTINGS
  // Short runs take their corner depth from the seed, so five seeds in a row see all of them
  function automatic int unsigned pick_k(bit long_run);
    int unsigned corners[5] = '{0, 1, 4, 127, 128};
    if (!long_run || $urandom_range(0, 9) < 4) return corners[seed % 5];
    return $urandom_range(0, TB_MAX_K);
  endfunction

  task automatic random_settings(bit long_run);
    /*verilator no_inline_task*/
    int unsigned length;
    int unsigned size;
    int unsigned depth = pick_k(long_run);
    if (long_run) begin
      size = $urandom_range(8, 12);
      if (TB_NUM_SLOTS > 256 && $urandom_range(0, 1) == 0) size = 8;
      if (size == 8 && TB_NUM_SLOTS > 256 && $urandom_range(0, 1) == 0) length = $urandom_range(TB_NUM_SLOTS / 4, TB_NUM_SLOTS);
      else if (size >= 10) length = $urandom_range(TB_MIN_ORBIT, 160);
      else if (size == 9) length = $urandom_range(TB_MIN_ORBIT, 600);
      else length = $urandom_range(TB_MIN_ORBIT, TB_NUM_SLOTS);

      // A draw above the slots of a 256-slot build is drawn again, so the other seeds keep their orbit
      if (length > TB_NUM_SLOTS) length = $urandom_range(TB_MIN_ORBIT, TB_NUM_SLOTS);
    end else begin
      size = $urandom_range(0, 4) == 0 ? 9 : 8;
      length = $urandom_range(0, 9) < 7 ? $urandom_range(TB_MIN_ORBIT, 160) : $urandom_range(TB_MIN_ORBIT, TB_NUM_SLOTS);
      if (size == 9 && length > 120) length = $urandom_range(TB_MIN_ORBIT, 120);
    end
    if (!cfg.randomize() with {
      orbit_len == length;
      nibble_size == size;
      afterglow_k == depth;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end

    // Offsets 0 and 1 put the expected BCR on the last or first crossing of a nibble
    case ($urandom_range(0, 7))
      0, 1: cfg.bc_offset = 0;
      2: cfg.bc_offset = 1;
      default: ;
    endcase

    // Stimulus settings drawn after the block settings
    cfg.abort_gap = $urandom_range(0, cfg.orbit_len / 4);
    cfg.train_gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0;
    cfg.glow_amplitude = real'($urandom_range(0, 100)) / 1000.0;
    cfg.glow_decay = real'($urandom_range(200, 700)) / 1000.0;
    cfg.glow_length = $urandom_range(1, 8);
    cfg.noise_rate = real'($urandom_range(0, 50)) / 1000.0;
    cfg.randomize_aux();
    cfg.build_fill();
    if ($urandom_range(0, 3) == 0) cfg.fill[cfg.orbit_len-1] = 1;
    env.digitizer.rate_permille = $urandom_range(0, 3) == 0 ? 110 : $urandom_range(0, 110);
    env.sink.stall_permille = $urandom_range(0, 3) == 0 ? 900 : $urandom_range(0, 900);
    env.sink.long_stall_permille = $urandom_range(0, 2);
    env.sink.long_stall_cycles = $urandom_range(500, 20000);

    // Scan mode is drawn last, so the draws above stay those of a run without it
    if ($urandom_range(0, 3) == 0) begin
      cfg.scan_mode = 1;
      if (!long_run || $urandom_range(0, 1) == 0) cfg.nibble_size = $urandom_range(NSIZE_SCAN_MIN, NSIZE_MIN - 1);
    end

    // One run in three takes long stalls of up to two to five nibbles, cut short to keep the drain cheap
    if ($urandom_range(0, 2) == 0) begin
      longint nibble_cycles = longint'(cfg.orbit_len << cfg.nibble_size) * TB_CYCLES_PER_XING;
      longint longest = nibble_cycles * $urandom_range(2, 5);
      if (longest > LONGEST_STALL) longest = LONGEST_STALL;
      env.sink.long_stall_cycles = int'(longest);
      if (env.sink.long_stall_permille == 0) env.sink.long_stall_permille = 1;
    end

    // The background section is drawn after every other setting, which it leaves as they were
    cfg.sec_bkg = $urandom_range(0, 1);
    random_templates(long_run);
    $display("%s", cfg.describe());
    $display("abort gap %0d, train gap %0d, rate %0d permille, stall %0d permille, long stalls %0d per 10000 cycles up to %0d",
             cfg.abort_gap, cfg.train_gap, env.digitizer.rate_permille, env.sink.stall_permille,
             env.sink.long_stall_permille, env.sink.long_stall_cycles);
    for (int p = 0; p < TB_PORTS; p++) begin
      $display("port %0d: delay %0d, window %0d to %0d, out of time %0d to %0d, phase %0d, channels %04h", p,
               cfg.port_delay[p], cfg.le_first[p], cfg.le_last[p], cfg.oot_first[p], cfg.oot_last[p],
               cfg.phase_offset[p], cfg.chan_mask[p]);
    end
    for (int j = 0; j < TB_COINC; j++) $display("pair %0d: groups %0d and %0d", j, cfg.coinc_a[j], cfg.coinc_b[j]);
  endtask

  // TEMPLATES
  // Drawn from a seed of their own, so the other draws stay as they were. In the short runs the digitizer
  // keeps template 0's afterglow for every group, which leaves the stimulus of a run without templates.
  int template_seed;
  int unsigned template_writes_done;

  task automatic random_templates(bit long_run);
    /*verilator no_inline_task*/
    int unsigned pattern;
    int unsigned chosen;
    template_seed = int'(seed) * 7919 + 17;
    cfg.template_defaults();
    if ($dist_uniform(template_seed, 0, 3) == 0) return;
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      for (int k = 1; k <= int'(cfg.afterglow_k); k++) begin
        cfg.set_h(t, k, 16'($dist_uniform(template_seed, 0, 4000) >> (k > 8 ? 4 : 0)));
      end
      cfg.template_amplitude[t] = real'($dist_uniform(template_seed, 0, 200)) / 1000.0;
      cfg.template_decay[t] = real'($dist_uniform(template_seed, 200, 800)) / 1000.0;
      cfg.template_length[t] = $dist_uniform(template_seed, 1, 16);
    end
    pattern = $dist_uniform(template_seed, 0, 3);
    chosen = $dist_uniform(template_seed, 0, TB_GROUPS - 1);
    foreach (cfg.template_sel[g]) begin
      case (pattern)
        0: cfg.template_sel[g] = g == int'(chosen) ? 2'd3 : 2'd0;
        1: cfg.template_sel[g] = g / TB_GROUPS_PER_PORT == int'(chosen) / TB_GROUPS_PER_PORT ? 2'd2 : 2'd0;
        default: cfg.template_sel[g] = 2'($dist_uniform(template_seed, 0, 3));
      endcase
    end
    if (!long_run) begin
      cfg.glow_follows_select = 0;
      foreach (cfg.glow_sel[g]) cfg.glow_sel[g] = 0;
    end
    $display("templates: selection %08h_%08h, pattern %0d, afterglow per group %s", cfg.template_select_word(1),
             cfg.template_select_word(0), pattern, cfg.glow_follows_select ? "from its template" : "of template 0");
  endtask

  // A selection word and a template word written in the middle of a nibble, away from the readout and the
  // reload, so that they act from the next nibble
  task automatic random_template_write();
    /*verilator no_inline_task*/
    int unsigned index = $dist_uniform(template_seed, 0, 1);
    int unsigned template_index = $dist_uniform(template_seed, 1, TB_TEMPLATES - 1);
    int unsigned word = $dist_uniform(template_seed, 0, (cfg.afterglow_k + 1) / 2);
    bit [1:0] selection[16];
    bit [15:0] taps[2];
    longint limit = env.crossing + (longint'(env.dut_orbit_len) << env.dut_nibble_size) * 2;
    if (word > 63) word = 63;
    foreach (selection[j]) selection[j] = 2'($dist_uniform(template_seed, 0, 3));
    foreach (taps[i]) taps[i] = 16'($dist_uniform(template_seed, 0, 3000));
    while (!(env.run && env.orbit_in_nibble == orbits_per_nibble() / 2 && env.bunch == 1 && !env.ag_reload) &&
           env.crossing < limit) begin
      @(posedge clk);
    end
    if (env.crossing >= limit) return;
    foreach (selection[j]) cfg.template_sel[16*index+j] = selection[j];
    cfg.set_h(template_index, 2 * word + 1, taps[0]);
    cfg.set_h(template_index, 2 * word + 2, taps[1]);
    env.push_write(index == 0 ? REG_TEMPLATE_SELECT0 : REG_TEMPLATE_SELECT1, cfg.template_select_word(index));
    env.push_write(template_base(template_index) + 10'(word),
                   {cfg.h_of(template_index, 2 * word + 2), cfg.h_of(template_index, 2 * word + 1)});
    template_writes_done++;
    wait_commands();
  endtask

  // FAULTS

  // Port parity or tag error aimed at one context crossing
  task automatic random_port_fault(bit tag);
    /*verilator no_inline_task*/
    int unsigned port = $urandom_range(0, TB_PORTS - 1);
    int unsigned length = env.current.orbit_len;
    longint first = env.current.first_crossing;
    longint finish = nibble_end_crossing();
    longint target;
    longint nibble = env.nibble_number;
    int position;
    case (wanted_position >= 0 ? port_case[wanted_position] : $urandom_range(0, 4))
      0: begin
        target = finish;
        nibble++;
      end
      1: target = finish - 1;
      2: target = finish - length + $urandom_range(0, length - 1);
      3: begin
        target = finish + $urandom_range(0, length - 1);
        nibble++;
      end
      default: target = env.crossing + 70 + $urandom_range(0, length);
    endcase
    if (target < env.crossing + 66 || target >= finish + length || !fault_allowed(nibble)) return;
    if (target < finish && nibble != env.nibble_number) return;
    if (target >= finish) position = position_of(target, finish, length, env.current.nibble_size);
    else position = position_of(target, first, length, env.current.nibble_size);
    if (!position_wanted(position)) return;
    if (tag) env.digitizer.tag_fault_at[port] = target;
    else env.digitizer.parity_fault_at[port] = target;
    port_fault_crossing[port] = target;
    fault_nibble = nibble;
    count_fault(tag ? FK_PORT_TAG : FK_PORT_PARITY, position);
  endtask

  function automatic int unsigned longest_delay();
    int unsigned longest = 0;
    foreach (cfg.port_delay[p]) if (cfg.port_delay[p] > longest) longest = cfg.port_delay[p];
    return longest;
  endfunction

  // Early, late or missing BCR, charged to the nibble of its expected crossing
  task automatic random_bcr_fault();
    /*verilator no_inline_task*/
    int unsigned length = env.dut_orbit_len;
    int kind = wanted_kind >= FK_BCR_EARLY && wanted_kind <= FK_BCR_MISSING ? wanted_kind : FK_BCR_EARLY + $urandom_range(0, 2);
    longint expected_at;
    longint nibble = env.nibble_number;
    int position;
    wait_commands();
    while (env.bunch != (cfg.bc_offset + 10) % length) @(posedge clk);
    expected_at = env.crossing + length - 11;
    if (env.current == null || !env.run || env.crossing < bcr_quiet_until) return;
    if (expected_at >= nibble_end_crossing()) nibble++;
    if (!fault_allowed(nibble) || (nibble != env.nibble_number && env.orbit_in_nibble + 1 < (1 << env.dut_nibble_size))) return;
    if (nibble == env.nibble_number) begin
      position = position_of(expected_at, env.current.first_crossing, env.current.orbit_len, env.current.nibble_size);
    end else position = position_of(expected_at, nibble_end_crossing(), env.current.orbit_len, env.current.nibble_size);
    if (!position_wanted(position)) return;
    case (kind)
      FK_BCR_EARLY: env.commands.bcr_shift = -1;
      FK_BCR_LATE: env.commands.bcr_shift = 1;
      default: env.commands.bcr_skip_next = 1;
    endcase
    fault_nibble = nibble;

    // The next BCR must be on time, or its adoption would be a jump: two anomalies in a row
    bcr_quiet_until = expected_at + 2 * length;
    while (env.crossing < expected_at) @(posedge clk);
    if (!env.run || env.current == null || env.nibble_number != nibble) begin
      $display("BCR fault at crossing %0d fell outside the planned nibble", expected_at);
      return;
    end
    position = position_of(expected_at, env.current.first_crossing, env.current.orbit_len, env.current.nibble_size);
    // A missing BCR reaches the map when its window closes, half an orbit after the expected crossing
    case (kind)
      FK_BCR_EARLY: env.current.bcr_flags[3] = 1;
      FK_BCR_LATE: env.current.bcr_flags[2] = 1;
      default: env.current.bcr_flags[1] = 1;
    endcase
    env.current.bcr_count++;
    env.current.pending_until[0] = env.cycle + TB_CYCLES_PER_XING * (kind == FK_BCR_MISSING ? length / 2 + 3 : 3);
    count_fault(kind, position);
    env.coverage.sample_fault(kind == FK_BCR_EARLY ? 1 : kind == FK_BCR_LATE ? 2 : 3, 0);
  endtask

  // A strobe moved by 1 to 11 cycles, clear of commands and of the BCR
  task automatic random_strobe_fault();
    /*verilator no_inline_task*/
    int unsigned late = $urandom_range(1, 11);
    int unsigned length = env.dut_orbit_len;
    int unsigned last_orbit = (1 << env.dut_nibble_size) - 1;
    int unsigned orbit_index;
    int unsigned start;
    if (wanted_kind == FK_STROBE_LATE) late = $urandom_range(1, 5);
    if (wanted_kind == FK_STROBE_EARLY) late = $urandom_range(6, 11);
    case (wanted_position >= 0 ? orbit_case[wanted_position] : $urandom_range(0, 2))
      0: orbit_index = 0;
      1: orbit_index = last_orbit;
      default: orbit_index = $urandom_range(1, last_orbit - 1);
    endcase
    if (orbit_index < env.orbit_in_nibble || !fault_allowed(env.nibble_number)) return;
    start = (cfg.bc_offset + 12 + $urandom_range(0, length - 40)) % length;
    wait_commands();
    wait_position(orbit_index, start);
    // A port word sampled twice or lost in the slip leaves its delay line up to 63 crossings later,
    // so the slip must end early enough for that word to land in the same nibble.
    if (env.bunch + 12 >= length || !fault_allowed(env.nibble_number)) return;
    if (env.crossing + 14 + longest_delay() >= nibble_end_crossing()) return;
    if (!position_wanted(position_of(env.crossing, env.current.first_crossing, env.current.orbit_len,
                                     env.current.nibble_size))) return;
    fault_nibble = env.nibble_number;
    env.current.nib_bad = 1;
    env.current.counts_unknown = 1;
    env.current.strobe_flag = 1;
    foreach (env.current.map_care[i]) env.current.map_care[i] = '0;
    if (late < 6) env.stretch_next = late;
    else env.shorten_left = 12 - late;
    count_fault(late < 6 ? FK_STROBE_LATE : FK_STROBE_EARLY,
                position_of(env.crossing, env.current.first_crossing, env.current.orbit_len, env.current.nibble_size));
    crossings(16);
  endtask

  // Histogram word struck after its update in the current crossing
  task automatic random_hist_fault(bit double);
    /*verilator no_inline_task*/
    int unsigned length = env.current.orbit_len;
    int unsigned last_orbit = (1 << env.current.nibble_size) - 1;
    int unsigned bunch;
    int unsigned port = $urandom_range(0, TB_PORTS - 1);
    int unsigned first_bit = $urandom_range(0, 127);
    int unsigned second_bit = (first_bit + $urandom_range(1, 127)) % 128;
    int unsigned orbit_index;
    int position;
    ulm_nibble struck;
    case (wanted_position >= 0 ? orbit_case[wanted_position] : $urandom_range(0, 2))
      0: orbit_index = 0;
      1: orbit_index = last_orbit;
      default: orbit_index = $urandom_range(1, last_orbit - 1);
    endcase
    if (wanted_position == FP_FIRST_CROSSING || wanted_position == FP_LAST_CROSSING) return;
    if (orbit_index < env.orbit_in_nibble || (orbit_index == env.orbit_in_nibble && env.bunch > length - 30)) return;
    if (!fault_allowed(env.nibble_number)) return;
    fault_nibble = env.nibble_number;
    bunch = $urandom_range(0, length - 25);
    wait_position(orbit_index, bunch + 20);
    struck = env.current;
    if (struck == null || struck.number != fault_nibble) return;
    hist_flip(bunch, port, first_bit);
    if (double) hist_flip(bunch, port, second_bit);
    env.strike_hist_word(bunch, double);
    position = orbit_index == 0 ? FP_RESTART_ORBIT : orbit_index == last_orbit ? FP_LAST_ORBIT : FP_MIDDLE;

    // Found at the readout in the last orbit, read by the next update otherwise. The environment
    // charges a corrected word of a normal crossing when that update reads it.
    if (double) begin
      if (orbit_index == last_orbit) struck.uncorrectable(bunch, port);
      else begin
        struck.status[bunch*TB_PORTS+port] = ECC_POISON;
        if (struck.hist_dbe == 0) struck.hist_first = {1'b1, 15'b0, 3'(port), 1'b0, 12'(bunch)};
        struck.hist_dbe++;
      end
    end else if (orbit_index == last_orbit) struck.corrected_at_readout(bunch, port);
    count_fault(double ? FK_HIST_DBE : FK_HIST_SBE, position);
  endtask

  // One coefficient copy word upset; the vote hides it, only the load count shows
  task automatic random_coef_fault();
    /*verilator no_inline_task*/
    int unsigned words = 64 + 16 + TB_NUM_SLOTS / 32;
    int unsigned length = env.dut_orbit_len;
    int unsigned last_orbit = (1 << env.dut_nibble_size) - 1;
    int unsigned orbit_index;
    int unsigned bunch;
    case (wanted_position >= 0 ? coef_case[wanted_position] : $urandom_range(0, 4))
      0: begin
        orbit_index = 0;
        bunch = 0;
      end
      1: begin
        orbit_index = last_orbit;
        bunch = length - 1;
      end
      2: begin
        orbit_index = 0;
        bunch = $urandom_range(1, length - 1);
      end
      3: begin
        orbit_index = last_orbit;
        bunch = $urandom_range(0, length - 2);
      end
      default: begin
        orbit_index = $urandom_range(1, last_orbit - 1);
        bunch = $urandom_range(0, length - 1);
      end
    endcase
    if (orbit_index < env.orbit_in_nibble || !fault_allowed(env.nibble_number)) return;
    fault_nibble = env.nibble_number;
    wait_position(orbit_index, bunch);
    if (env.current == null || env.nibble_number != fault_nibble) return;
    env.map_care_default[7] = 32'hFF00_FFFF;
    env.current.map_care[7] = 32'hFF00_FFFF;
    coef_flip($urandom_range(0, 2), $urandom_range(0, words - 1), $urandom_range(0, 31));
    count_fault(FK_COEF, position_of(env.crossing, env.current.first_crossing, env.current.orbit_len,
                                     env.current.nibble_size));
  endtask

  // One flipped bit in a read frame; the frame must be flushed and cost nothing else
  task automatic random_command_fault();
    /*verilator no_inline_task*/
    ulm_frame frame;
    int unsigned length = env.dut_orbit_len;
    int unsigned flipped = $urandom_range(1, 31);
    int unsigned last_orbit = (1 << env.dut_nibble_size) - 1;
    int unsigned orbit_index;
    int unsigned bunch = cfg.bc_offset % length;
    case (wanted_position >= 0 ? orbit_case[wanted_position] : $urandom_range(0, 2))
      0: orbit_index = 0;
      1: orbit_index = last_orbit;
      default: orbit_index = $urandom_range(1, last_orbit - 1);
    endcase
    if (wanted_position == FP_LAST_CROSSING) return;

    // A frame queued in the last crossing of a nibble starts in the first crossing of the next one
    if (wanted_position == FP_FIRST_CROSSING) begin
      orbit_index = last_orbit;
      bunch = length - 1;
    end
    if (orbit_index < env.orbit_in_nibble || !fault_allowed(env.nibble_number)) return;
    fault_nibble = env.nibble_number;
    wait_commands();
    wait_position(orbit_index, bunch);
    if (env.nibble_number != fault_nibble) return;
    frame = ulm_frame::read(cfg.chip_id, REG_ID);
    frame.kind = FRAME_RAW;
    frame.free_position = 1;
    frame.bits[flipped] = !frame.bits[flipped];
    env.commands.push(frame);
    wait_sent(frame, "read frame with a flipped bit");
    count_fault(FK_COMMAND, position_of(frame.start_crossing, env.current.first_crossing, env.current.orbit_len,
                                        env.current.nibble_size));
    command_flips++;
    crossings(IDLE_GUARD + 2);
  endtask

  // SLOT WORD UPSETS
  // Only the first 2048 words of a slot are struck, so every build reaches them through macro row 0.
  localparam int SLOT_MACRO_WORDS = 2048;
  localparam int SLOT_WORD_W = 39;

  bit slot_flip_pending;
  int unsigned slot_flip_slot;
  int unsigned slot_flip_address;
  int unsigned slot_flip_bit;

`ifndef ULM_TB_NO_FAULTS
  always @(negedge clk) begin
    if (slot_flip_pending) begin
      if (slot_flip_slot == 0) `ULM_SLOT0.g_macro.g_row[0].g_col[0].g_k1.u_macro.u_core.flip(11'(slot_flip_address), 6'(slot_flip_bit));
      else `ULM_SLOT1.g_macro.g_row[0].g_col[0].g_k1.u_macro.u_core.flip(11'(slot_flip_address), 6'(slot_flip_bit));
    end
  end
`endif

  function automatic logic [SLOT_WORD_W-1:0] slot_peek(int unsigned slot, int unsigned address);
`ifdef ULM_TB_NO_FAULTS
    return 'x;
`else
    if (slot == 0) return `ULM_SLOT0.g_macro.g_row[0].g_col[0].g_k1.u_macro.u_core.peek(11'(address));
    return `ULM_SLOT1.g_macro.g_row[0].g_col[0].g_k1.u_macro.u_core.peek(11'(address));
`endif
  endfunction

  task automatic slot_flip(int unsigned slot, int unsigned address, int unsigned bit_index);
    /*verilator no_inline_task*/
    slot_flip_slot = slot;
    slot_flip_address = address;
    slot_flip_bit = bit_index;
    slot_flip_pending = 1;
    @(negedge clk);
    @(posedge clk);
    slot_flip_pending = 0;
  endtask

  // A bunch word of a record held in its slot by the sink, found by its content, struck before it is sent
  task automatic random_slot_fault(bit double);
    /*verilator no_inline_task*/
    int unsigned last_orbit = (1 << env.dut_nibble_size) - 1;
    int unsigned target;
    longint limit;
    ulm_expected_record rec;
    bit [31:0] slot_word;
    int unsigned number;
    int unsigned length;
    int unsigned bunch;
    int found_slot = -1;
    int found_address = -1;
    int hits = 0;
    int unsigned first_bit = $urandom_range(0, SLOT_WORD_W - 1);
    int unsigned second_bit = (first_bit + $urandom_range(1, SLOT_WORD_W - 1)) % SLOT_WORD_W;
    if (!faults_compiled() || !fault_allowed(env.nibble_number) || env.orbit_in_nibble >= last_orbit) return;
    wait_position(last_orbit, 0);
    if (env.scoreboard.busy_slots() != 0 || env.sink.words.size() != 0 || m_axis_tvalid === 1'b1) return;
    if (!fault_allowed(env.nibble_number)) return;
    fault_nibble = env.nibble_number + 1;
    env.sink.hold = 1;
    target = env.nibbles_finished + 1;
    while (env.nibbles_finished < target && env.run) @(posedge clk);
    limit = env.crossing + 4 * env.dut_orbit_len + 2000;
    while (m_axis_tvalid !== 1'b1 && env.crossing < limit) @(posedge clk);
    if (m_axis_tvalid !== 1'b1 || env.scoreboard.expected.size() == 0) begin
      env.sink.hold = 0;
      return;
    end
    void'(env.scoreboard.expected.first(number));
    rec = env.scoreboard.expected[number];
    length = rec.words[3][12:0];
    bunch = $urandom_range(16, length - 1);

    // A slot holds the corrected value before the pedestal is taken off, as the model's last nibble has it
    if (env.model.raw.size() != length) begin
      env.sink.hold = 0;
      return;
    end
    slot_word = {16'(env.model.mu_c_prime[bunch]), 16'(env.model.raw[bunch])};

    // The struck word must be the only one in both slots that holds its value
    for (int slot = 0; slot < 2; slot++) begin
      for (int address = 0; address < SLOT_MACRO_WORDS; address++) begin
        logic [SLOT_WORD_W-1:0] stored = slot_peek(slot, address);
        for (int shift = 0; shift <= SLOT_WORD_W - 32; shift++) begin
          if (stored[shift+:32] === slot_word) begin
            found_slot = slot;
            found_address = address;
            hits++;
          end
        end
      end
    end
    if (hits != 1 || bunch >= SLOT_MACRO_WORDS) begin
      $display("slot fault not placed: bunch %0d word %08h found %0d times", bunch, slot_word, hits);
      for (int address = 0; address < 4; address++) begin
        $display("slot words at %0d: %010h %010h, record bunch word %08h", address, slot_peek(0, address),
                 slot_peek(1, address), rec.words[REC_HEADER_WORDS+address]);
      end
      env.sink.hold = 0;
      return;
    end

    slot_flip(found_slot, found_address, first_bit);
    if (double) slot_flip(found_slot, found_address, second_bit);
    if (double) begin
      rec.words[rec.length()-3] = 32'h0001_0000;
      rec.words[rec.length()-2] = {1'b1, 19'b0, 12'(bunch)};
      rec.care[REC_HEADER_WORDS+bunch] = '0;
    end else rec.words[rec.length()-3] = 32'h0000_0001;
    rec.care[rec.length()-1] = '0;
    $display("slot %0d address %0d (bunch %0d of record %0d) struck at bits %0d%s", found_slot, found_address, bunch,
             number, first_bit, double ? $sformatf(" and %0d", second_bit) : "");
    count_fault(FK_SLOT, position_of(env.crossing, env.current.first_crossing, env.current.orbit_len,
                                     env.current.nibble_size));
    if (double) slot_dbe_done++;
    else slot_sbe_done++;
    env.sink.hold = 0;
  endtask

  // A strobe slip can sample a command bit twice or lose one, which the decoder model does not follow,
  // so there is none in scan mode.
  task automatic random_fault();
    /*verilator no_inline_task*/
    case ($urandom_range(0, 11))
      0: random_port_fault(0);
      1: random_port_fault(1);
      2, 3: random_bcr_fault();
      4: if (!env.dut_scan_mode) random_strobe_fault();
      5: random_hist_fault(0);
      6: random_hist_fault(1);
      7: random_coef_fault();
      8: random_slot_fault(0);
      9: random_slot_fault(1);
      default: random_command_fault();
    endcase
  endtask

  // SCAN STEPS
  // A step anywhere that clears the BCR, or one with a flipped bit placed right after the BCR like the
  // read of random_command_fault, so that its guard ends before the next BCR
  task automatic random_step();
    /*verilator no_inline_task*/
    ulm_frame frame;
    bit flip = $urandom_range(0, 3) == 0;
    frame = ulm_frame::scan_step(16'($urandom), flip ? $urandom_range(0, 31) : -1);
    frame.free_position = 1;
    wait_commands();
    if (flip) begin
      if (!fault_allowed(env.nibble_number)) return;
      fault_nibble = env.nibble_number;
      while (env.bunch != cfg.bc_offset % env.dut_orbit_len) @(posedge clk);
      command_flips++;
    end else frame.not_before = env.crossing + $urandom_range(0, env.dut_orbit_len << env.dut_nibble_size);
    env.commands.push(frame);
    wait_sent(frame, "step frame", (env.dut_orbit_len << env.dut_nibble_size) + 2 * env.dut_orbit_len);
    $display("crossing %0d: step %04h%s ended in bunch %0d of orbit %0d of nibble %0d", env.crossing, frame.step,
             flip ? $sformatf(" with bit %0d flipped", frame.flipped) : "", env.bunch, env.orbit_in_nibble,
             env.nibble_number);
    if (flip) crossings(IDLE_GUARD + 2);
  endtask

  // COMMANDS
  task automatic random_read();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit [9:0] addr;
    bit [31:0] expected;
    case ($urandom_range(0, 3))
      0: begin
        addr = REG_ID;
        expected = ID_VALUE;
      end
      1: begin
        addr = REG_ORBIT_LEN;
        expected = cfg.orbit_len;
      end
      2: begin
        addr = REG_NIBBLE_SIZE;
        expected = cfg.nibble_size;
      end
      default: begin
        addr = REG_AFTERGLOW_K;
        expected = cfg.afterglow_k;
      end
    endcase
    check_reg(addr, expected, "random read");
  endtask

  task automatic random_back_to_back_reads();
    /*verilator no_inline_task*/
    ulm_frame first;
    ulm_frame second;
    bit other_chip = $urandom_range(0, 1);
    wait_commands();
    first = ulm_frame::read(other_chip ? cfg.chip_id ^ 5'(1 << $urandom_range(0, 4)) : cfg.chip_id, REG_ID);
    second = ulm_frame::read(cfg.chip_id, REG_ORBIT_LEN);
    first.follower = second;
    env.commands.push(first);
    wait_sent(second, "second of two back-to-back reads", 2000);
    crossings(RDBK_DELAY + RDBK_BITS + 4);
    if (second.refused) reads_refused_sent++;
    if (!second.refused || (!other_chip && first.readback != ID_VALUE)) begin
      test_errors++;
      $error("back-to-back reads, other chip first %b: first read %08h, second refused %b", other_chip,
             first.readback, second.refused);
    end
  endtask

  task automatic random_refused_write();
    /*verilator no_inline_task*/
    bit [9:0] addr;
    case ($urandom_range(0, 6))
      6: addr = REG_SELFTEST;
      0: addr = REG_GROUP_ENABLE;
      1: addr = REG_STRAY;
      2: addr = REG_GROUP_MASK + 10'($urandom_range(0, 15));
      3: addr = REG_COEF_H + 10'($urandom_range(0, 63));
      4: addr = REG_COEF_GAIN + 10'($urandom_range(0, 15));
      default: addr = REG_COEF_FILL + 10'($urandom_range(0, TB_NUM_SLOTS / 32 - 1));
    endcase
    if (!env.run) return;
    write_reg(addr, addr == REG_SELFTEST ? 32'h1 : $urandom);
  endtask

  task automatic random_fast(bit [7:0] code);
    /*verilator no_inline_task*/
    ulm_frame frame = ulm_frame::fast(code);
    env.commands.push(frame);
    wait_sent(frame, "fast command");
    if (code == OPC_SOFT_RESET) soft_resets_sent++;
  endtask

  // SOFT RESET WITH BUSY SLOTS
  // The sink holds a record on the stream until `slots` slots are busy, and for `until_drop` until a
  // nibble is dropped as well. A soft reset then frees the waiting slot while the held record goes out
  // whole. With `race` the soft reset waits until the waiting record is READY (a correction takes at
  // most eight orbits), and the sink is released at full rate so that the held record's CRC word is
  // taken within a few cycles of the cut-off in the orbit-start crossing where the soft reset acts.
  // The waiting record then starts just before or just after the cut-off.
  task automatic random_held_soft_reset(int unsigned slots, bit until_drop, bit race = 0);
    /*verilator no_inline_task*/
    int unsigned limit = env.nibbles_finished + 4;
    int unsigned drops = env.nibbles_dropped;
    int unsigned acted = env.soft_resets_acted;
    int unsigned stall = env.sink.stall_permille;
    int unsigned long_stall = env.sink.long_stall_permille;
    longint deadline;
    env.sink.hold = 1;
    while (env.run && env.nibbles_finished < limit &&
           !(m_axis_tvalid === 1'b1 && env.scoreboard.busy_slots() >= slots && (!until_drop || env.nibbles_dropped > drops))) begin
      @(posedge clk);
    end
    if (m_axis_tvalid === 1'b1 && env.scoreboard.busy_slots() >= slots) begin
      $display("crossing %0d: soft reset sent with %0d slots busy, a record held on the stream and %0d nibbles dropped",
               env.crossing, env.scoreboard.busy_slots(), env.nibbles_dropped - drops);
      if (race) wait_position(10, 0);
      random_fast(OPC_SOFT_RESET);
      if (race && env.run && env.orbit_in_nibble != 0) release_at_cut_off();
      deadline = env.crossing + 4 * env.dut_orbit_len;
      while (env.soft_resets_acted == acted && env.crossing < deadline) @(posedge clk);
      crossings($urandom_range(0, 2 * env.dut_orbit_len));
      if (slots >= 2) held_soft_resets++;
    end
    env.sink.hold = 0;
    env.sink.stall_permille = stall;
    env.sink.long_stall_permille = long_stall;
  endtask

  // The soft reset was just sent and acts at the next orbit start. The held record's words are then
  // taken one per cycle, so the release cycle sets the cycle of its CRC word. Once the gap between a
  // CRC word and the next record has been seen, the waiting record's start is aimed at the cut-off.
  task automatic release_at_cut_off();
    /*verilator no_inline_task*/
    longint orbit_start_cycle;
    longint crc_cycle;
    longint release_cycle;
    int remaining;
    int offset = $urandom_range(0, 28) - 27;
    if (env.start_gap > 0) offset = $urandom_range(0, 6) - 3 - env.start_gap;
    @(negedge clk);
    remaining = ulm_model::record_length(env.dut_orbit_len, env.dut_sec_aux, env.dut_sec_bkg) - env.sink.words.size();
    orbit_start_cycle = env.cycle - env.phase + longint'(TB_CYCLES_PER_XING) * (env.dut_orbit_len - env.bunch);
    crc_cycle = orbit_start_cycle + ulm_env::SEND_LAST_PHASE + offset;
    release_cycle = crc_cycle - remaining;
    while (env.cycle < release_cycle) @(negedge clk);
    env.sink.stall_permille = 0;
    env.sink.long_stall_permille = 0;
    env.sink.stall_left = 0;
    env.sink.hold = 0;
    $display("crossing %0d: sink released with %0d words of the held record left, CRC word aimed at phase %0d of the orbit start",
             env.crossing, remaining, crc_cycle - orbit_start_cycle);
  endtask

  // The sink held until both slots are full and a nibble is dropped
  task automatic random_hold();
    /*verilator no_inline_task*/
    int unsigned target = env.nibbles_dropped + 1;
    int unsigned limit = env.nibbles_finished + 4;
    env.sink.hold = 1;
    while (env.nibbles_dropped < target && env.nibbles_finished < limit && env.run) @(posedge clk);
    crossings(env.dut_orbit_len * 3);
    env.sink.hold = 0;
    holds_done++;
  endtask

  // LONG HOLD
  // The sink holds the record on the stream until a boundary reopens the tag of the record waiting
  // behind it, and lets go at a random crossing of the next nibble and a half, while faults and
  // commands go on. Only short nibbles are held this long, to keep the run cheap.
  localparam int LONG_HOLD_CROSSINGS = 16384;  // longest nibble held, in crossings
  localparam int LONG_HOLD_NIBBLES = 7;

  bit long_hold;
  int unsigned long_hold_reopened;
  int unsigned long_hold_limit;
  longint long_hold_release = -1;
  int unsigned long_holds_done;

  always @(posedge clk) begin
    if (long_hold && env_ready && env != null) begin
      if (long_hold_release < 0 && env.reopenings != long_hold_reopened) begin
        long_hold_release = env.crossing + $urandom_range(0, (env.dut_orbit_len << env.dut_nibble_size) * 3 / 2);
      end
      if (!env.run || env.nibbles_finished >= long_hold_limit ||
          long_hold_release >= 0 && env.crossing >= long_hold_release) begin
        env.sink.hold = 0;
        long_hold = 0;
        long_hold_release = -1;
      end
    end
  end

  task automatic random_long_hold();
    /*verilator no_inline_task*/
    if (long_hold || (env.dut_orbit_len << env.dut_nibble_size) > LONG_HOLD_CROSSINGS) return;
    long_hold_reopened = env.reopenings;
    long_hold_limit = env.nibbles_finished + LONG_HOLD_NIBBLES;
    long_hold_release = -1;
    long_hold = 1;
    long_holds_done++;
    env.sink.hold = 1;
    $display("crossing %0d: the sink holds its record until a held tag is reopened", env.crossing);
  endtask

  // IDLE REFUSALS
  // Made once the block is idle, so that only the reason under test refuses them: out-of-range values,
  // accesses to unmapped or read-only addresses, a run enable with an orbit longer than the slots and
  // one during a self-test.
  localparam int SELFTEST_CROSSINGS = (1 << 18) / TB_CYCLES_PER_XING;

  task automatic idle_refusals();
    bit [31:0] value;
    bit ok;
    bit [9:0] unmapped[4] = '{10'h007, 10'h027, 10'h150, 10'h3FF};
    longint limit = env.crossing + 64 * env.dut_orbit_len;
    while (!env.idle() && env.crossing < limit) @(posedge clk);
    crossings(4);
    if (!env.idle()) begin
      test_errors++;
      $error("the block did not become idle for the refusal checks");
      return;
    end
    write_reg(REG_NIBBLE_SIZE, $urandom_range(0, 1) ? $urandom_range(0, env.dut_scan_mode ? NSIZE_SCAN_MIN - 1 : NSIZE_MIN - 1) :
                                                      $urandom_range(13, 15));
    write_reg(REG_AFTERGLOW_K, $urandom_range(TB_MAX_K + 1, 255));
    check_reg(REG_NIBBLE_SIZE, cfg.nibble_size, "nibble size after an out-of-range write");
    check_reg(REG_AFTERGLOW_K, cfg.afterglow_k, "afterglow depth after an out-of-range write");
    if (env.dut_scan_mode && env.dut_nibble_size < NSIZE_MIN) begin
      write_reg(REG_SCAN_CONTROL, 32'h0);
      check_reg(REG_SCAN_CONTROL, 32'h1, "scan mode cleared with a nibble size below 8");
    end
    write_reg(unmapped[$urandom_range(0, 3)], $urandom);
    write_reg(REG_ID, $urandom);
    peek_reg(unmapped[$urandom_range(0, 3)], value, ok);
    if (!ok || value != 0) begin
      test_errors++;
      $error("read of an unmapped address: read-back %b, value %08h", ok, value);
    end

    // BCRs pause while the counter wraps at the slot count
    env.commands.bcr_enable = 0;
    write_reg(REG_ORBIT_LEN, $urandom_range(TB_NUM_SLOTS + 1, 8191));
    write_reg(REG_CONTROL, 32'h1);
    check_reg(REG_CONTROL, 32'h0, "run enable with an orbit longer than the slots");
    write_reg(REG_ORBIT_LEN, cfg.orbit_len);
    env.commands.bcr_enable = 1;
    crossings(3 * cfg.orbit_len);

    // The self-test leaves every RAM at zero, the coefficient store included, so it comes last
    env.push_write(REG_SELFTEST, 32'h1);
    write_reg(REG_CONTROL, 32'h1);
    limit = env.crossing + SELFTEST_CROSSINGS;
    do read_reg(REG_STATUS, value); while (value[ST_SELFTEST_BUSY] && env.crossing < limit);
    if (value[ST_SELFTEST_BUSY] || !value[ST_SELFTEST_DONE]) begin
      test_errors++;
      $error("self-test still running after %0d crossings, STATUS %08h", SELFTEST_CROSSINGS, value);
    end
    env.selftest_finished();
    check_reg(REG_SELFTEST_RESULT, 32'h0, "self-test result");
    check_reg(REG_CONTROL, 32'h0, "run enable during the self-test");
  endtask

  // The soft_reset_busy tests take the soft reset cases in turn
  int unsigned soft_reset_case;

  task automatic random_command();
    /*verilator no_inline_task*/
    int unsigned pick = $urandom_range(0, 39);
    int unsigned scenario = $urandom_range(0, 6);
    if (soft_reset_focus && $urandom_range(0, 1) == 0) begin
      pick = 19;
      scenario = soft_reset_case % 8;
      soft_reset_case++;
    end

    // The other holds of the sink would end a long hold
    if (long_hold && pick inside {19, 21}) pick = 24;
    case (pick)
      0, 1, 2, 3, 4, 5, 6, 7: random_read();
      8, 9, 10: random_back_to_back_reads();
      11, 12, 13, 14, 15: random_refused_write();
      16, 17: random_fast(OPC_ECR);
      18: random_fast(OPC_NIBBLE_START);
      19: begin
        case (scenario)
          0: random_held_soft_reset(2, 0);
          1: random_held_soft_reset(2, 1);
          4: random_held_soft_reset(1, 0);
          5, 7: random_held_soft_reset(2, 0, 1);
          2: begin
            // It waits for the restart orbit to end, with the slot of the nibble read out in FILL
            wait_commands();
            wait_position(0, 1);
            random_fast(OPC_SOFT_RESET);
          end
          3: begin
            stop_run();
            random_fast(OPC_SOFT_RESET);
            crossings($urandom_range(1, 3) * env.dut_orbit_len);
            start_run();
          end
          default: random_fast(OPC_SOFT_RESET);
        endcase
      end
      20: begin
        stop_run();
        crossings($urandom_range(0, 3 * env.dut_orbit_len));
        if ($urandom_range(0, 2) == 0) random_fast(OPC_SOFT_RESET);
        start_run();
      end
      21: if (env.dut_scan_mode) random_long_hold(); else if ($urandom_range(0, 1) == 0) random_hold();
      22, 23: if (env.dut_scan_mode) random_long_hold(); else random_fault();
      34, 35, 36, 37, 38, 39: if (env.dut_scan_mode) random_step(); else random_fault();
      default: random_fault();
    endcase
  endtask

  // Struck histogram words by the reads that found them, struck slot words by the sender's reads
  task automatic check_word_error_counters();
    /*verilator no_inline_task*/
    check_reg(REG_EM_COUNTER + 10'(EV_HIST_SBE), env.hist_sbe_events, "EV_HIST_SBE, struck histogram words corrected");
    check_reg(REG_EM_COUNTER + 10'(EV_HIST_DBE), env.hist_dbe_events, "EV_HIST_DBE, uncorrectable words read out");
    check_reg(REG_EM_COUNTER + 10'(EV_HIST_POISON), env.hist_poison_events, "EV_HIST_POISON, struck words poisoned");
    check_reg(REG_EM_COUNTER + EVENT_SLOT_SBE, slot_sbe_done, "EV_SLOT_SBE, slot words with one flipped bit");
    check_reg(REG_EM_COUNTER + EVENT_SLOT_DBE, slot_dbe_done, "EV_SLOT_DBE, slot words with two flipped bits");
  endtask

  // TOP-LEVEL RANDOM TEST
  task automatic random_regression(bit long_run);
    /*verilator no_inline_task*/
    int unsigned nibbles;
    longint opened;
    int unsigned abandoned = 0;
    int unsigned finished = 0;
    int unsigned lost = 0;
    bit [31:0] value;
    // The faults that are drawn need the fault hooks, which a build can leave out
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    if (!$value$plusargs("NIBBLES=%d", nibbles)) nibbles = long_run ? 4 : 6;
    foreach (port_fault_crossing[p]) port_fault_crossing[p] = -1;
    random_settings(long_run);
    hardware_reset();
    configure();
    start_run();

    while (env.nibbles_finished < nibbles || long_hold) begin
      crossings($urandom_range((env.dut_orbit_len << env.dut_nibble_size) / 8,
                               (env.dut_orbit_len << env.dut_nibble_size) / 3));
      if (env.run) random_command();
      else start_run();
      if (long_run && env.run && $dist_uniform(template_seed, 0, 5) == 0) random_template_write();
    end
    stop_run();
    drain();
    if (env.sink.gaps != 0) begin
      test_errors++;
      $error("%0d cycles without a word inside a record while the sink stayed ready", env.sink.gaps);
    end
    if (env.readout.active != null && !env.readout.active.readout_cut) begin
      test_errors++;
      $error("the readout of nibble %0d never ended", env.readout.active.number);
    end

    // Every nibble opened ended in a record, a drop or an abandon
    opened = env.nibble_number + 1;
    for (int n = 0; n < opened; n++) begin
      if (!env.nibble_end_cycle.exists(n) || env.nibble_end_cycle[n] < 0) abandoned++;
      else finished++;
    end
    foreach (env.scoreboard.expected[number]) if (env.scoreboard.expected[number].optional) lost++;
    $display("nibbles opened %0d: finished %0d (records %0d, dropped %0d), abandoned %0d; records matched %0d, freed by a soft reset %0d, left undecided %0d",
             opened, finished, env.records_expected, env.nibbles_dropped, abandoned, env.scoreboard.matched,
             env.records_freed, lost);
    $display("soft resets sent %0d, acted %0d, with both slots busy and a record held on the stream %0d",
             soft_resets_sent, env.soft_resets_acted, held_soft_resets);
    $display("records that started after a soft reset acted and were kept %0d, freed just after the stream went idle %0d",
             env.records_kept, env.close_races);
    if (finished != env.records_expected + env.nibbles_dropped ||
        env.scoreboard.matched + env.records_freed != env.records_expected ||
        env.scoreboard.received != env.scoreboard.matched || lost != 0) begin
      test_errors++;
      $error("nibbles not accounted for");
    end
    if (soft_reset_focus && held_soft_resets == 0) begin
      test_errors++;
      $error("no soft reset was sent with both slots busy");
    end
    if (holds_done != 0 && env.nibbles_dropped < holds_done) begin
      test_errors++;
      $error("%0d holds of the sink across two nibble ends dropped only %0d nibbles", holds_done, env.nibbles_dropped);
    end
    foreach (random_faults[k]) if (random_faults[k] != 0) $display("fault kind %0d injected %0d times", k, random_faults[k]);
    $display("template writes in the run %0d, template corrections predicted again %0d", template_writes_done,
             env.recorrections);
    $display("long holds %0d, held maps reopened %0d, merged records %0d, map words left out near a hand-over %0d",
             long_holds_done, env.reopenings, env.merged_records, env.merge_words_open);
    check_word_error_counters();

    idle_refusals();

    // Counters the model predicts
    check_counter(RFC_WRITE_REFUSED, env.writes_refused, "CFG writes refused in a run or out of range");
    check_counter(RFC_RUN_REFUSED, env.runs_refused, "run enables refused");
    check_counter(RFC_SELFTEST_REFUSED, env.selftests_refused, "self-test starts refused in a run");
    check_counter(RFC_READ_BUSY, reads_refused_sent, "reads refused for a busy line");
    check_counter(RFC_BAD_ADDR, env.bad_accesses, "accesses to unmapped or read-only addresses");
    read_reg(REG_RF_COUNTER + RFC_CMD_OPCODE, value);
    begin
      bit [31:0] parity;
      read_reg(REG_RF_COUNTER + RFC_CMD_PARITY, parity);
      if (value + parity != command_flips) begin
        test_errors++;
        $error("%0d command frames flushed (opcode %0d, parity %0d), %0d frames were sent with a flipped bit",
               value + parity, value, parity, command_flips);
      end
    end
    check_counter(RFC_STEP_IGNORED, env.steps_ignored, "steps ignored with scan mode off or outside a run");
    check_reg(REG_EM_COUNTER + EV_SCAN_OPEN, env.scan_opens, "nibbles opened in scan mode");
    check_reg(REG_EM_COUNTER + EV_STEP_UNCERTAIN, env.uncertain_events, "frames flushed in scan mode during a run");
    $display("scan mode %b: steps acted %0d (%0d at a boundary), flushes in scan mode %0d", env.dut_scan_mode,
             env.steps_acted, env.step_boundaries, env.scan_flushes);
    sample_event_counters();
  endtask

  // FAULT POSITION SWEEPS
  // One fault per nibble, each kind at each position it can take; a position not reached in three
  // nibbles fails the test.
  bit slot_double;

  task automatic fault_of_kind(int kind);
    /*verilator no_inline_task*/
    case (kind)
      FK_PORT_PARITY: random_port_fault(0);
      FK_PORT_TAG: random_port_fault(1);
      FK_BCR_EARLY, FK_BCR_LATE, FK_BCR_MISSING: random_bcr_fault();
      FK_STROBE_EARLY, FK_STROBE_LATE: random_strobe_fault();
      FK_HIST_SBE: random_hist_fault(0);
      FK_HIST_DBE: random_hist_fault(1);
      FK_COEF: random_coef_fault();
      FK_COMMAND: random_command_fault();
      default: random_slot_fault(slot_double);
    endcase
  endtask

  task automatic fault_sweep(int kinds[$], int positions[$], int offset);
    /*verilator no_inline_task*/
    int unsigned length = $urandom_range(TB_MIN_ORBIT, 100);
    if (!cfg.randomize() with {
      orbit_len == length;
      nibble_size == 8;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    if (offset >= 0) cfg.bc_offset = offset;

    // Short port delays leave room for a strobe slip late in the last orbit
    foreach (cfg.port_delay[p]) cfg.port_delay[p] = 6'($urandom_range(0, 15));
    env.sink.stall_permille = 300;
    $display("%s", cfg.describe());
    hardware_reset();
    fault_nibble = -1;
    bcr_quiet_until = -1;
    configure();

    // Counters from zero once every coefficient word is written
    write_reg(REG_CLEAR, 32'h1);
    slot_sbe_done = 0;
    slot_dbe_done = 0;
    start_run();
    foreach (kinds[k]) begin
      foreach (positions[i]) begin
        int unsigned placed = random_faults[kinds[k]];
        int unsigned limit = env.nibbles_finished + 3;
        if (kinds[k] == FK_SLOT && i > 1) continue;
        wanted_kind = kinds[k];
        wanted_position = kinds[k] == FK_SLOT ? -1 : positions[i];
        slot_double = i == 1;
        while (random_faults[kinds[k]] == placed && env.nibbles_finished < limit) begin
          fault_of_kind(kinds[k]);
          crossings(1);
        end
        if (random_faults[kinds[k]] == placed) begin
          test_errors++;
          $error("fault kind %0d was not placed at position %0d within three nibbles", kinds[k], positions[i]);
        end
      end
    end
    wanted_kind = -1;
    wanted_position = -1;
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(4);

    // Every struck word is counted once. A coefficient copy upset is counted at least once.
    check_word_error_counters();
    if (random_faults[FK_COEF] != 0) begin
      bit [31:0] value;
      read_reg(REG_RF_COUNTER + RFC_COEF_VOTE, value);
      if (value < random_faults[FK_COEF]) begin
        test_errors++;
        $error("RFC_COEF_VOTE %0d after %0d coefficient copy upsets", value, random_faults[FK_COEF]);
      end
    end
    sample_event_counters();
  endtask

  // ONE UPSET, ONE EVENT
  // One flipped bit of the state of the slot in correction. The formatter faults, and the afterglow
  // unit, whose slot reads then stop returning, must not count a second EV_ILLEGAL for the same upset.
  task automatic slot_illegal_state_counted_once();
    ulm_nibble struck;
    int unsigned slot;
    short_orbit(80);
    fault_run_start();
    struck = env.last_finished;
    wait_job_start(slot);
    clocks(CORRECTION_DELAY);
    flip_register(FLIP_SLOT_STATE, slot, 0);
    pause_processing_checkers();
    report_drop(struck, 0);
    fault_run_end(2);
    check_event(EV_ILLEGAL, 1, "one slot state upset, EV_ILLEGAL");
    check_event(EV_TIMEOUT, 0, "one slot state upset, EV_TIMEOUT");
  endtask

  // Names random_short_<seed> and random_long_<anything> select the two weightings
  task automatic random_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    if (name.len() >= 12 && name.substr(0, 11) == "random_short") random_regression(0);
    else if (name.len() >= 15 && name.substr(0, 14) == "soft_reset_busy") begin
      soft_reset_focus = 1;
      random_regression(0);
    end
    else if (name.len() >= 11 && name.substr(0, 10) == "random_long") random_regression(1);
    else if (name == "fault_sweep_ports") begin
      fault_sweep('{FK_PORT_PARITY, FK_PORT_TAG}, '{FP_FIRST_CROSSING, FP_RESTART_ORBIT, FP_MIDDLE, FP_LAST_ORBIT,
                                                   FP_LAST_CROSSING}, -1);
    end else if (name == "fault_sweep_bcr") begin
      fault_sweep('{FK_BCR_EARLY, FK_BCR_LATE, FK_BCR_MISSING}, '{FP_RESTART_ORBIT, FP_MIDDLE, FP_LAST_ORBIT}, 40);
    end else if (name == "fault_sweep_bcr_edges") begin
      // Offset 1 puts the expected BCR on bunch 0, offset 0 on the last bunch of the orbit
      fault_sweep('{FK_BCR_EARLY, FK_BCR_LATE, FK_BCR_MISSING}, '{FP_FIRST_CROSSING}, 1);
      fault_sweep('{FK_BCR_EARLY, FK_BCR_LATE, FK_BCR_MISSING}, '{FP_LAST_CROSSING}, 0);
    end else if (name == "fault_sweep_state") begin
      fault_sweep('{FK_STROBE_EARLY, FK_STROBE_LATE, FK_HIST_SBE, FK_HIST_DBE, FK_COMMAND},
                  '{FP_RESTART_ORBIT, FP_MIDDLE, FP_LAST_ORBIT}, -1);
    end else if (name == "fault_sweep_command_edges") begin
      fault_sweep('{FK_COMMAND}, '{FP_FIRST_CROSSING, FP_FIRST_CROSSING}, -1);
    end else if (name == "fault_sweep_stores") begin
      fault_sweep('{FK_SLOT, FK_COEF}, '{FP_FIRST_CROSSING, FP_RESTART_ORBIT, FP_MIDDLE, FP_LAST_ORBIT,
                                         FP_LAST_CROSSING}, -1);
    end else known = 0;
  endtask

  // DIRECTED RUNS AT EVERY NIBBLE SIZE
  task automatic records_at_nibble_size(int unsigned size, int unsigned records);
    /*verilator no_inline_task*/
    if (!cfg.randomize() with {
      orbit_len == TB_MIN_ORBIT;
      nibble_size == size;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    env.sink.stall_permille = 500;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(records);
    sample_event_counters();
  endtask

  // Every crossing counted once at 20 MHz per channel and a sink stalled 90% of cycles
  task automatic counting_at_nibble_size(int unsigned size);
    /*verilator no_inline_task*/
    if (!cfg.randomize() with {
      orbit_len == TB_MIN_ORBIT;
      nibble_size == size;
      afterglow_k <= 16;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    // Half the crossings of every channel carry a hit before the physics adds its own, so the
    // measured rate stays at 20 MHz or above whatever mu the seed draws.
    env.digitizer.rate_permille = 500;
    env.sink.stall_permille = 900;
    env.sink.long_stall_permille = 1;
    env.sink.long_stall_cycles = 4000;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(2);
    $display("full rate: %0d readouts, %0d words checked, %0d mismatches, %0.1f MHz per channel, sink ready %0.1f%% of cycles",
             env.readout.readouts, env.readout.words_checked, env.readout.mismatches,
             40.0 * real'(env.digitizer.channel_hits) / real'(env.digitizer.channel_samples),
             100.0 * real'(env.sink.ready_cycles) / real'(env.sink.cycles));
    if (40.0 * real'(env.digitizer.channel_hits) / real'(env.digitizer.channel_samples) < 20.0) begin
      test_errors++;
      $error("hit rate below 20 MHz per channel");
    end
    if (env.readout.readouts < 2 || env.nibbles_dropped != 0) begin
      test_errors++;
      $error("%0d readouts checked, %0d nibbles dropped", env.readout.readouts, env.nibbles_dropped);
    end
  endtask

  // Full orbit at the product size with bunch NUM_SLOTS - 1 filled, one record
  task automatic filled_last_slot_full_orbit();
    /*verilator no_inline_task*/
    int unsigned slots = TB_NUM_SLOTS;
    if (!cfg.randomize() with {
      orbit_len == slots;
      nibble_size == 8;
      afterglow_k <= 16;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    cfg.abort_gap = 40;
    cfg.build_fill();
    cfg.fill[cfg.orbit_len-1] = 1;
    env.sink.stall_permille = 0;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(1);
  endtask
