  // AFTERGLOW TEMPLATES

  // The model refuses a template word written while the afterglow unit reloads, so it follows that level
  always @(posedge clk) begin
    if (env_ready && env != null) env.note_ag_reload(dut.stat.ag_reload === 1'b1);
  end

  // SETTINGS
  task automatic template_settings(int unsigned length, int unsigned depth);
    /*verilator no_inline_task*/
    if (!cfg.randomize() with {
      orbit_len == length;
      nibble_size == 8;
      afterglow_k == depth;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
  endtask

  // Four distinct afterglows in the digitizer, each undone by its own template
  function automatic void four_glows();
    real amplitude[TB_TEMPLATES] = '{0.05, 0.15, 0.25, 0.10};
    real decay[TB_TEMPLATES] = '{0.5, 0.6, 0.3, 0.8};
    int unsigned length[TB_TEMPLATES] = '{6, 10, 4, 16};
    cfg.glow_amplitude = amplitude[0];
    cfg.glow_decay = decay[0];
    cfg.glow_length = length[0];
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      cfg.template_amplitude[t] = amplitude[t];
      cfg.template_decay[t] = decay[t];
      cfg.template_length[t] = length[t];
    end
    for (int t = 0; t < TB_TEMPLATES; t++) cfg.matched_template(t);
  endfunction

  // Small random taps past the matched ones, so that every coefficient up to K takes part
  function automatic void fill_taps();
    for (int t = 0; t < TB_TEMPLATES; t++) begin
      for (int k = 1; k <= int'(cfg.afterglow_k); k++) begin
        if (cfg.h_of(t, k) == 0) cfg.set_h(t, k, 16'($urandom_range(0, 150)));
      end
    end
  endfunction

  // Every port holds one group of each template, so each class has eight groups
  function automatic void spread_selection();
    foreach (cfg.template_sel[g]) cfg.template_sel[g] = 2'((g + g / TB_GROUPS_PER_PORT) % TB_TEMPLATES);
  endfunction

  task automatic check_templates_read_back();
    /*verilator no_inline_task*/
    check_reg(REG_TEMPLATE_SELECT0, cfg.template_select_word(0), "template selection, groups 0 to 15");
    check_reg(REG_TEMPLATE_SELECT1, cfg.template_select_word(1), "template selection, groups 16 to 31");
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      check_reg(template_base(t), {cfg.h_of(t, 2), cfg.h_of(t, 1)}, $sformatf("template %0d, word 0", t));
    end
  endtask

  // Bunches of the expected records with `classes` template classes in use
  task automatic expect_classes(int unsigned classes);
    /*verilator no_inline_task*/
    $display("bunches by template classes in use: %0d none, %0d one, %0d two, %0d three, %0d four",
             env.bunches_by_classes[0], env.bunches_by_classes[1], env.bunches_by_classes[2],
             env.bunches_by_classes[3], env.bunches_by_classes[4]);
    if (env.bunches_by_classes[classes] == 0) begin
      test_errors++;
      $error("no bunch of an expected record had %0d template classes", classes);
    end
  endtask

  task automatic tpl_records(int unsigned records);
    /*verilator no_inline_task*/
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    check_templates_read_back();
    start_run();
    wait_nibbles(records);
    stop_run();
    drain();
    check_matched(records);
  endtask

  // DIRECTED
  task automatic tpl_four_classes();
    /*verilator no_inline_task*/
    template_settings(80, 16);
    four_glows();
    spread_selection();
    tpl_records(3);
    expect_classes(4);
  endtask

  task automatic tpl_one_group_class();
    /*verilator no_inline_task*/
    int unsigned group = 13;
    template_settings(80, 8);
    four_glows();
    cfg.template_sel[group] = 2;
    cfg.group_enable[group] = 1;
    tpl_records(3);
    expect_classes(2);
  endtask

  task automatic tpl_depth(int unsigned length, int unsigned depth);
    /*verilator no_inline_task*/
    template_settings(length, depth);
    four_glows();
    fill_taps();
    spread_selection();
    tpl_records(2);
    expect_classes(4);
  endtask

  // CLASS WITHOUT A VALID GROUP
  // Each group corrected on its own with its template, then averaged over the groups valid at the bunch.
  // A group left out at a bunch enters its recursion there with raw mu, or with zero when `zero_input`.
  // The result is in LSB of corrected mu, with the pedestal taken from the same averages.
  function automatic void per_group_correction(ulm_nibble nib, word_q_t words, bit zero_input,
                                               output real corrected[]);
    int unsigned length = nib.orbit_len;
    int unsigned passes = 1 + (cfg.afterglow_k + length - 1) / length;
    bit [31:0] valid_mask = words[4];
    real sum[];
    int unsigned count[];
    real pedestal = 0.0;
    int unsigned empty = 0;
    sum = new[length];
    count = new[length];
    foreach (sum[b]) begin
      sum[b] = 0.0;
      count[b] = 0;
    end
    for (int g = 0; g < TB_GROUPS; g++) begin
      real y[];
      bit valid[];
      y = new[passes * length];
      valid = new[length];
      for (int b = 0; b < int'(length); b++) begin
        int unsigned n0 = nib.zc[b*TB_GROUPS+g];
        valid[b] = valid_mask[g] && n0 != 0 && !env.model.word_excluded(nib, b, g / TB_GROUPS_PER_PORT);
      end
      for (int s = 0; s < int'(passes * length); s++) begin
        int unsigned b = s % length;
        int unsigned n0 = nib.zc[b*TB_GROUPS+g];
        real input_value;
        real acc = 0.0;
        if (valid[b]) input_value = real'(env.model.gain_mu(env.model.log_mu(n0, nib.nibble_size), n0, env.model.gain(g)));
        else input_value = zero_input ? 0.0 : real'(words[REC_HEADER_WORDS+b][15:0]);
        for (int k = 1; k <= int'(cfg.afterglow_k) && k <= s; k++) acc += real'(cfg.h_of(cfg.template_sel[g], k)) / 65536.0 * y[s-k];
        y[s] = input_value - acc;
      end
      for (int b = 0; b < int'(length); b++) begin
        if (!valid[b]) continue;
        sum[b] += y[(passes-1)*length+b] / 2.0;
        count[b]++;
      end
    end
    corrected = new[length];
    foreach (corrected[b]) begin
      corrected[b] = count[b] == 0 ? 0.0 : sum[b] / count[b];
      if (!cfg.fill[b]) begin
        pedestal += corrected[b];
        empty++;
      end
    end
    if (empty != 0) pedestal /= empty;
    foreach (corrected[b]) corrected[b] -= pedestal;
  endfunction

  // The block rounds each class mean, each recursion step, the halving, the combination and the pedestal,
  // each by up to half an LSB, and its reciprocal of 28 is 1.8e-4 high. Through the recursion (gain under
  // 1.5 here) that adds up to under 3 LSB of corrected mu, so we allow 4. Zero in place of raw mu for the
  // empty class moves the next bunch by about 40 LSB in this setting. The row runs 256 orbits per nibble
  // so that no group saturates, because a group left out of its class at a single bunch parts the
  // per-class and per-group recursions by more than the rounding.
  localparam real TPL_GROUP_TOLERANCE = 4.0;

  // Class 1 is port 3's four groups and loses them at one bunch to a double-bit error. The bunch ends a
  // train, so an empty class fed zero would move the next bunches and the pedestal.
  task automatic tpl_class_empty_dbe();
    /*verilator no_inline_task*/
    int unsigned bunch = 43;
    int unsigned port = 3;
    ulm_nibble struck;
    bit found = 0;
    real reference[];

    template_settings(80, 16);
    cfg.mu_milli = 1000;
    cfg.train_gap = 4;
    cfg.build_fill();
    cfg.group_enable = '1;
    four_glows();
    foreach (cfg.template_sel[g]) cfg.template_sel[g] = g / TB_GROUPS_PER_PORT == port ? 2'd1 : 2'd0;
    env.keep_records = 1;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(1);
    wait_position((1 << cfg.nibble_size) - 1, bunch + 20);
    hist_flip(bunch, port, 3);
    hist_flip(bunch, port, 40);
    struck = env.current;
    env.current.uncorrectable(bunch, port);
    wait_nibbles(1);
    if (env.model.class_count(bunch, 1) != 0 || env.model.class_count(bunch, 0) != TB_GROUPS - TB_GROUPS_PER_PORT) begin
      test_errors++;
      $error("bunch %0d kept %0d groups in class 1 and %0d in class 0", bunch, env.model.class_count(bunch, 1),
             env.model.class_count(bunch, 0));
    end
    wait_nibbles(1);
    stop_run();
    drain();
    check_matched(3);

    foreach (env.kept[i]) begin
      if (env.kept[i].size() <= REC_HEADER_WORDS || env.kept[i][1] != struck.number) continue;
      found = 1;
      for (int zero_input = 0; zero_input < 2; zero_input++) begin
        real largest = 0.0;
        int worst = -1;
        per_group_correction(struck, env.kept[i], zero_input, reference);
        foreach (reference[b]) begin
          real difference = real'($signed(env.kept[i][REC_HEADER_WORDS+b][31:16])) - reference[b];
          if (difference < 0.0) difference = -difference;
          if (difference > largest) begin
            largest = difference;
            worst = b;
          end
        end
        $display("per-group correction with %s for the groups left out: largest difference %0.2f LSB at bunch %0d (limit %0.1f)",
                 zero_input ? "zero" : "raw mu", largest, worst, TPL_GROUP_TOLERANCE);
        if (!zero_input && largest > TPL_GROUP_TOLERANCE) begin
          test_errors++;
          $error("corrected mu of bunch %0d is %0.2f LSB from the per-group correction", worst, largest);
        end
        if (zero_input && largest <= TPL_GROUP_TOLERANCE) begin
          test_errors++;
          $error("the tolerance does not tell raw mu from zero in the empty class (%0.2f LSB)", largest);
        end
      end
    end
    if (!found) begin
      test_errors++;
      $error("no record of nibble %0d to compare with the per-group correction", struck.number);
    end
  endtask

  // NO VALID GROUP
  // Only port 0 counts, so the double-bit error leaves bunch 101 without a valid group: first every
  // group on template 0 as in release 1.0, then port 0's groups on four templates.
  task automatic tpl_no_valid_group();
    /*verilator no_inline_task*/
    int unsigned bunch = 101;
    int unsigned port = 0;
    template_settings(160, 16);
    cfg.group_enable = 32'h0000_000F;
    four_glows();
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) begin
        for (int j = 0; j < TB_GROUPS_PER_PORT; j++) cfg.template_sel[j] = 2'(j);
        $display("%s", cfg.describe());
        configure();
        check_templates_read_back();
      end
      start_run();
      wait_nibbles(1);
      wait_position((1 << cfg.nibble_size) - 1, bunch + 20);
      hist_flip(bunch, port, 3);
      hist_flip(bunch, port, 40);
      env.current.uncorrectable(bunch, port);
      wait_nibbles(1);
      if (env.model.classes_at(bunch) != 0 || env.model.raw[bunch] != 0) begin
        test_errors++;
        $error("bunch %0d kept a valid group (%0d classes, raw %0d)", bunch, env.model.classes_at(bunch),
               env.model.raw[bunch]);
      end
      $display("bunch %0d without a valid group: corrected %0d, series 0 gives %0d, pedestal %0d", bunch,
               env.model.corrected[bunch], env.model.series_c[0][bunch], env.model.pedestal);
      wait_nibbles(1);
      stop_run();
      drain();
      check_matched(3 * (phase + 1));
    end
    expect_classes(0);
  endtask

  // WRITES IN A RUN
  function automatic bit [31:0] rotated_selection(int unsigned index);
    bit [31:0] word = cfg.template_select_word(index);
    return {word[1:0], word[31:2]};
  endfunction

  // A selection written in the readout acts from the next nibble, a template word from the nibble read out
  task automatic tpl_writes_during_readout();
    /*verilator no_inline_task*/
    ulm_frame select;
    ulm_frame tap;
    longint finish;
    bit [31:0] word;
    template_settings(200, 16);
    cfg.bc_offset = 0;
    four_glows();
    spread_selection();
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);
    finish = env.crossing;
    word = rotated_selection(0);
    select = ulm_frame::write(cfg.chip_id, REG_TEMPLATE_SELECT0, word);
    tap = ulm_frame::write(cfg.chip_id, REG_COEF_HT2, {16'd900, 16'd20000});
    env.commands.push(select);
    env.commands.push(tap);
    wait_sent(tap, "template word");
    if (tap.last_crossing >= finish + cfg.orbit_len || env.recorrections != 1) begin
      test_errors++;
      $error("the writes did not land in the readout (nibble end in crossing %0d, last bit in %0d, %0d corrections predicted again)",
             finish, tap.last_crossing, env.recorrections);
    end
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(4);
    check_reg(REG_TEMPLATE_SELECT0, word, "selection written in a readout");
    check_reg(REG_COEF_HT2, {16'd900, 16'd20000}, "template word written in a readout");
  endtask

  // Writes in a correction act from the next nibble, and a template word that lands in the reload is
  // refused. The reload is placed from the one of the nibble before, which the same settings repeat.
  task automatic tpl_writes_during_correction();
    /*verilator no_inline_task*/
    ulm_frame select;
    ulm_frame tap;
    ulm_frame late;
    longint finish;
    longint offset;
    longint span;
    longint target;
    bit [31:0] word;
    longint limit;
    template_settings(200, 16);
    cfg.bc_offset = 100;
    four_glows();
    spread_selection();
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(2);
    finish = env.crossing;
    limit = finish + 4 * cfg.orbit_len;
    while (!(env.reload_nibble == longint'(env.last_finished.number) && !env.ag_reload) && env.crossing < limit) begin
      @(posedge clk);
    end
    if (env.crossing >= limit) begin
      test_errors++;
      $error("no template reload seen after the nibble end in crossing %0d", finish);
      return;
    end
    offset = env.reload_start - finish;
    span = env.reload_end - env.reload_start;
    $display("reload from crossing %0d to %0d, %0d crossings after the nibble end", env.reload_start,
             env.reload_end, offset);

    word = rotated_selection(1);
    select = ulm_frame::write(cfg.chip_id, REG_TEMPLATE_SELECT1, word);
    tap = ulm_frame::write(cfg.chip_id, REG_COEF_HT1, {16'd700, 16'd15000});
    env.commands.push(select);
    env.commands.push(tap);
    wait_sent(tap, "template word");
    if (env.recorrections != 0 || env.template_writes_refused != 0) begin
      test_errors++;
      $error("the writes after the reload reached the correction running (%0d predicted again, %0d refused)",
             env.recorrections, env.template_writes_refused);
    end

    wait_nibbles(1);
    finish = env.crossing;
    target = finish + offset + span / 2;
    late = ulm_frame::write(cfg.chip_id, REG_COEF_HT3 + 10'd5, 32'h1234_5678);
    late.free_position = 1;
    late.not_before = target - longint'(late.length()) + 1;
    env.commands.push(late);
    wait_sent(late, "template word in the reload", 1000);
    $display("template word ends in crossing %0d, reload from %0d to %0d", late.last_crossing, env.reload_start,
             env.reload_end);
    if (env.template_writes_refused != 1) begin
      test_errors++;
      $error("the template word did not land in the reload (%0d refused)", env.template_writes_refused);
    end
    wait_nibbles(2);
    stop_run();
    drain();
    check_matched(5);
    check_counter(RFC_WRITE_REFUSED, env.writes_refused, "template word refused in a reload");
    check_reg(REG_TEMPLATE_SELECT1, word, "selection written in a correction");
    check_reg(REG_COEF_HT1, {16'd700, 16'd15000}, "template word written in a correction");
    check_reg(REG_COEF_HT3 + 10'd5, {cfg.h_of(3, 12), cfg.h_of(3, 11)}, "template word refused in a reload");
  endtask

  // STATISTICS
  // Expected corrected mu of a correction of each group with its own afterglow's template, in mu. At the
  // zero-counting mean of every bunch the four series and the pedestal are linear, so that is the mean the
  // block gives when every group selects the template of its afterglow.
  function automatic void ideal_correction(int unsigned orbits, output real expected[], output real variance[]);
    int unsigned length = cfg.orbit_len;
    int unsigned passes = 1 + (cfg.afterglow_k + length - 1) / length;
    int unsigned members[TB_TEMPLATES] = '{default: 0};
    int unsigned empty = 0;
    real pedestal = 0.0;
    real weight[];
    foreach (cfg.glow_sel[g]) members[cfg.glow_sel[g]]++;
    weight = new[length];
    foreach (cfg.fill[b]) if (!cfg.fill[b]) empty++;
    foreach (weight[b]) weight[b] = cfg.fill[b] ? 1.0 : -real'(length - empty) / real'(empty);
    expected = new[length];
    variance = new[1];
    variance[0] = 0.0;
    foreach (expected[b]) expected[b] = 0.0;
    for (int t = 0; t < TB_TEMPLATES; t++) begin
      real mean[];
      real spread[];
      real y[];
      real response[];
      if (members[t] == 0) continue;
      mean = new[length];
      spread = new[length];
      for (int b = 0; b < int'(length); b++) zero_count_moments(cfg.true_mu(b, t), orbits, mean[b], spread[b]);
      y = new[passes * length];
      for (int s = 0; s < int'(passes * length); s++) begin
        real acc = 0.0;
        for (int k = 1; k <= int'(cfg.afterglow_k) && k <= s; k++) acc += real'(cfg.h_of(t, k)) / 65536.0 * y[s-k];
        y[s] = mean[s%length] - acc;
      end
      for (int b = 0; b < int'(length); b++) expected[b] += real'(members[t]) / TB_GROUPS * y[(passes-1)*length+b];

      // Variance of the weighted sum over the bunches, each class mean of independent groups
      response = new[3 * length];
      for (int j = 0; j < int'(3 * length); j++) begin
        response[j] = j == 0 ? 1.0 : 0.0;
        for (int k = 1; k <= int'(cfg.afterglow_k) && k <= j; k++) response[j] -= real'(cfg.h_of(t, k)) / 65536.0 * response[j-k];
      end
      for (int b = 0; b < int'(length); b++) begin
        real gain = 0.0;
        foreach (response[j]) gain += response[j] * weight[(b+j)%length];
        variance[0] += real'(members[t]) / (TB_GROUPS * TB_GROUPS) * spread[b] * gain * gain;
      end
    end
    foreach (expected[b]) begin
      if (!cfg.fill[b]) pedestal += expected[b];
    end
    if (empty != 0) pedestal /= empty;
    foreach (expected[b]) expected[b] -= pedestal;
  endfunction

  // Four afterglows over four classes of eight groups, corrected with their templates or, with
  // `template0`, every group with template 0. The test passes when the mean lies within 4 sigma of the
  // per-group correction, or with `template0` when it does not.
  task automatic tpl_mu_statistics(int unsigned records, bit template0);
    /*verilator no_inline_task*/
    real expected[];
    real variance[];
    real deviation_sum = 0.0;
    real variance_sum = 0.0;
    int unsigned samples = 0;
    int unsigned used = 0;
    real z;
    template_settings(80, 16);
    cfg.randomize_masks = 0;
    cfg.set_defaults();
    cfg.orbit_len = 80;
    cfg.afterglow_k = 16;
    cfg.mu_milli = 1000;
    cfg.noise_rate = 0.05;
    cfg.build_fill();
    four_glows();
    spread_selection();
    cfg.glow_follows_select = 0;
    foreach (cfg.glow_sel[g]) begin
      cfg.glow_sel[g] = cfg.template_sel[g];
      if (template0) cfg.template_sel[g] = 0;
    end
    cfg.apply_scan_nibble();
    env.keep_records = 1;
    $display("%s", cfg.describe());
    hardware_reset();
    configure();
    start_run();
    wait_nibbles(records);
    stop_run();
    drain();
    ideal_correction(1 << cfg.nibble_size, expected, variance);
    foreach (env.kept[i]) begin
      word_q_t words = env.kept[i];
      if (words.size() <= REC_HEADER_WORDS || words[3][12:0] != cfg.orbit_len) continue;
      used++;
      for (int b = 0; b < int'(cfg.orbit_len); b++) begin
        if (!cfg.fill[b]) continue;
        deviation_sum += real'($signed(words[REC_HEADER_WORDS+b][31:16])) / 2048.0 - expected[b];
        samples++;
      end
      variance_sum += variance[0];
    end
    z = variance_sum > 0.0 ? deviation_sum / $sqrt(variance_sum) : 99.0;
    $display("corrected mu over %0d records: %0d bunch samples, mean deviation %0.6f, sigma of the mean %0.6f, z = %0.2f",
             used, samples, samples != 0 ? deviation_sum / samples : 0.0,
             samples != 0 ? $sqrt(variance_sum) / samples : 0.0, z);
    if (samples < 100) begin
      test_errors++;
      $error("only %0d bunch samples", samples);
    end else if (!template0 && (z > 4.0 || z < -4.0)) begin
      test_errors++;
      $error("corrected mu is %0.2f standard deviations from the per-group correction", z);
    end else if (template0 && z <= 4.0 && z >= -4.0) begin
      test_errors++;
      $error("template 0 for every group gives corrected mu within 4 standard deviations (z = %0.2f)", z);
    end
  endtask

  // LATENCY AND BACKPRESSURE
  function automatic void tpl_every_section();
    cfg.sec_aux = 1;
    cfg.sec_bkg = 1;
    cfg.drift_edges = 1;
    cfg.le_scan_ports = 8'hFF;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.oot_first[p] = 3'd5;
      cfg.oot_last[p] = 3'd7;
    end
    four_glows();
    fill_taps();
    spread_selection();
  endfunction

  task automatic tpl_latency_k128();
    /*verilator no_inline_task*/
    longint unsigned latency;
    template_settings(TB_NUM_SLOTS, 128);
    tpl_every_section();
    env.sink.stall_permille = 0;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(1);
    latency = env.sink.last_word_cycle - env.nibble_end_cycle[0];
    $display("latency from the end of nibble 0 to its CRC word with four templates and every section: %0d cycles (limit 400000)",
             latency);
    if (env.nibble_end_cycle[0] < 0 || env.scoreboard.received == 0 || latency > 400000) begin
      test_errors++;
      $error("latency %0d cycles is above 400000 or was not measured", latency);
    end
    expect_classes(4);
  endtask

  task automatic tpl_stall_90();
    /*verilator no_inline_task*/
    template_settings(TB_NUM_SLOTS, 128);
    tpl_every_section();
    env.digitizer.rate_permille = 500;
    env.sink.stall_permille = 900;
    env.sink.long_stall_permille = 1;
    env.sink.long_stall_cycles = 4000;
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(2);
    if (env.nibbles_dropped != 0) begin
      test_errors++;
      $error("%0d nibbles dropped with four templates and the sink stalled 90%% of cycles", env.nibbles_dropped);
    end
  endtask

  task automatic run_tpl_test(string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "tpl_four_classes": tpl_four_classes();
      "tpl_one_group_class": tpl_one_group_class();
      "tpl_class_empty_dbe": tpl_class_empty_dbe();
      "tpl_no_valid_group": tpl_no_valid_group();
      "tpl_k0": tpl_depth(80, 0);
      "tpl_k1": tpl_depth(200, 1);
      "tpl_k128": tpl_depth(200, 128);
      "tpl_k128_orbit80": tpl_depth(80, 128);
      "tpl_writes_during_readout": tpl_writes_during_readout();
      "tpl_writes_during_correction": tpl_writes_during_correction();
      "tpl_mu_statistics": tpl_mu_statistics(12, 0);
      "tpl_mu_statistics_long": tpl_mu_statistics(24, 0);
      "tpl_mu_statistics_template0": tpl_mu_statistics(12, 1);
      "tpl_latency_k128", "tpl_latency_k128_full_orbit": tpl_latency_k128();
      "tpl_stall_90", "tpl_stall_90_full_orbit": tpl_stall_90();
      default: known = 0;
    endcase
  endtask
