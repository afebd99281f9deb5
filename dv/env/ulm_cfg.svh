class ulm_cfg;

  // BLOCK SETTINGS
  rand int unsigned orbit_len;
  rand int unsigned nibble_size;
  rand int unsigned afterglow_k;
  rand int unsigned bc_offset;
  rand bit [4:0] chip_id;
  bit scan_mode;  // SCAN_CONTROL bit 0
  int unsigned scan_nibble;  // +SCAN_NIBBLE=n, 0 when not given
  rand bit [7:0] stray_frac;
  rand int unsigned stray_strikes;
  rand int unsigned stray_min_clean;
  bit [5:0] port_delay[TB_PORTS];
  bit [2:0] le_first[TB_PORTS];
  bit [2:0] le_last[TB_PORTS];
  bit [15:0] chan_mask[TB_PORTS];
  bit [15:0] group_mask[TB_GROUPS];
  bit [31:0] group_enable;
  bit [15:0] gain[TB_GROUPS];
  bit [15:0] h[TB_MAX_K + 1];  // h[0] unused
  bit [15:0] h_template[1:TB_TEMPLATES-1][TB_MAX_K + 1];  // templates 1 to 3, laid out as h
  bit [1:0] template_sel[TB_GROUPS];
  bit fill[];  // set = filled bunch
  bit [5:0] port_delay_live[TB_PORTS];  // delays the block holds now

  // AUXILIARY HISTOGRAM SETTINGS
  bit sec_aux;  // RECORD_SECTIONS bit 0
  bit [7:0] le_scan_ports;
  bit [4:0] coinc_a[TB_COINC];
  bit [4:0] coinc_b[TB_COINC];
  bit [2:0] oot_first[TB_PORTS];
  bit [2:0] oot_last[TB_PORTS];

  // BACKGROUND COUNTERS
  bit sec_bkg;  // RECORD_SECTIONS bit 1

  // STIMULUS SETTINGS
  rand int unsigned mu_milli;  // mean pile-up of a filled bunch, in 1/1000
  int unsigned abort_gap = 8;
  int unsigned train_gap = 0;
  real glow_amplitude = 0.05;
  real glow_decay = 0.5;
  int unsigned glow_length = 6;
  real template_amplitude[1:TB_TEMPLATES-1];  // afterglow of templates 1 to 3, template 0 above
  real template_decay[1:TB_TEMPLATES-1];
  int unsigned template_length[1:TB_TEMPLATES-1];
  bit glow_follows_select = 1;  // the digitizer's afterglow per group from template_sel or glow_sel
  bit [1:0] glow_sel[TB_GROUPS];
  real noise_rate = 0.02;  // out-of-window noise per channel and crossing
  bit full_rate = 0;  // every channel near 20 MHz
  bit randomize_delays = 1;
  bit randomize_masks = 1;
  bit drift_edges = 0;  // leading edges from the drift-time distribution instead of the window
  int unsigned phase_offset[TB_PORTS];  // clock phase of each port, in bins

  constraint c_geometry {
    orbit_len inside {[TB_MIN_ORBIT : TB_NUM_SLOTS]};
    nibble_size inside {[8 : 12]};
    afterglow_k inside {[0 : TB_MAX_K]};
    bc_offset < orbit_len;
    stray_strikes inside {[0 : 7]};
    stray_min_clean inside {[0 : 31]};
    mu_milli inside {[200 : 2500]};
  }

  function new();
    nibble_size = 8;
    orbit_len = TB_MIN_ORBIT;
    if (!$value$plusargs("SCAN_NIBBLE=%d", scan_nibble)) scan_nibble = 0;
    if (scan_nibble != 0 && (scan_nibble < NSIZE_SCAN_MIN || scan_nibble >= NSIZE_MIN)) begin
      $fatal(1, "+SCAN_NIBBLE=%0d is outside the scan-only sizes %0d to %0d", scan_nibble, NSIZE_SCAN_MIN,
             NSIZE_MIN - 1);
    end
    set_defaults();
    apply_scan_nibble();
  endfunction

  // A row whose case does not depend on the nibble size can run in scan mode at a short one. The size
  // is set again after every draw and when the settings are written, so it replaces the test's own.
  function void apply_scan_nibble();
    if (scan_nibble == 0) return;
    scan_mode = 1;
    nibble_size = scan_nibble;
  endfunction

  function void set_defaults();
    afterglow_k = 4;
    bc_offset = 0;
    chip_id = 5'd3;
    stray_frac = 8'd64;
    stray_strikes = 0;
    stray_min_clean = 4;
    mu_milli = 1000;
    group_enable = '1;
    for (int p = 0; p < TB_PORTS; p++) begin
      port_delay[p] = 6'(p * 3);
      le_first[p] = 3'd1;
      le_last[p] = 3'd4;
      chan_mask[p] = 16'hFFFF;
    end
    for (int g = 0; g < TB_GROUPS; g++) begin
      group_mask[g] = 16'hF << (4 * (g % 4));
      gain[g] = 16'h4000;
    end
    for (int k = 0; k <= TB_MAX_K; k++) h[k] = 0;
    for (int k = 1; k <= 4; k++) h[k] = 16'(3000 >> (k - 1));
    template_defaults();
    aux_defaults();
    build_fill();
  endfunction

  // Every group on template 0 and templates 1 to 3 cleared, as after reset. The digitizer's afterglow
  // of templates 1 to 3 is that of template 0 until a test sets its own.
  function void template_defaults();
    glow_follows_select = 1;
    foreach (template_sel[g]) begin
      template_sel[g] = 0;
      glow_sel[g] = 0;
    end
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      for (int k = 0; k <= TB_MAX_K; k++) h_template[t][k] = 0;
      template_amplitude[t] = glow_amplitude;
      template_decay[t] = glow_decay;
      template_length[t] = glow_length;
    end
  endfunction

  function bit templates_at_reset();
    foreach (template_sel[g]) if (template_sel[g] != 0) return 0;
    for (int t = 1; t < TB_TEMPLATES; t++) begin
      for (int k = 0; k <= TB_MAX_K; k++) if (h_template[t][k] != 0) return 0;
    end
    return 1;
  endfunction

  function bit [15:0] h_of(int unsigned template_index, int unsigned k);
    return template_index == 0 ? h[k] : h_template[template_index][k];
  endfunction

  function void set_h(int unsigned template_index, int unsigned k, bit [15:0] value);
    if (template_index == 0) h[k] = value;
    else h_template[template_index][k] = value;
  endfunction

  function bit [31:0] template_select_word(int unsigned index);
    bit [31:0] word = '0;
    for (int j = 0; j < 16; j++) word[2*j+:2] = template_sel[16*index+j];
    return word;
  endfunction

  // Afterglow of the digitizer for one template
  function void glow_of(int unsigned template_index, output real amplitude, output real decay,
                        output int unsigned length);
    if (template_index == 0) begin
      amplitude = glow_amplitude;
      decay = glow_decay;
      length = glow_length;
    end else begin
      amplitude = template_amplitude[template_index];
      decay = template_decay[template_index];
      length = template_length[template_index];
    end
  endfunction

  // Template of the digitizer's afterglow for a group
  function int unsigned glow_template(int unsigned group);
    return glow_follows_select ? template_sel[group] : glow_sel[group];
  endfunction

  // Coefficients that undo the digitizer's afterglow of a template exactly: with m[b] = x[b] +
  // sum a_k x[b-k], the recursion y[b] = m[b] - sum h_k y[b-k] gives y = x when h_k = a_k.
  function void matched_template(int unsigned template_index);
    real amplitude;
    real decay;
    int unsigned length;
    real scale;
    glow_of(template_index, amplitude, decay, length);
    scale = amplitude;
    for (int k = 1; k <= TB_MAX_K; k++) begin
      bit [15:0] value = 0;
      if (k <= int'(length) && k <= int'(afterglow_k)) value = 16'($rtoi(scale * 65536.0 + 0.5));
      set_h(template_index, k, value);
      scale *= decay;
    end
  endfunction

  // Reset values of the auxiliary registers, section off
  function void aux_defaults();
    sec_aux = 0;
    sec_bkg = 0;
    le_scan_ports = 8'hFF;
    for (int j = 0; j < TB_COINC; j++) begin
      coinc_a[j] = '0;
      coinc_b[j] = '0;
    end
    for (int p = 0; p < TB_PORTS; p++) begin
      oot_first[p] = 3'd7;
      oot_last[p] = 3'd0;
      phase_offset[p] = 0;
    end
  endfunction

  function bit aux_at_reset();
    if (sec_aux || sec_bkg || le_scan_ports != 8'hFF) return 0;
    for (int j = 0; j < TB_COINC; j++) if (coinc_a[j] != 0 || coinc_b[j] != 0) return 0;
    for (int p = 0; p < TB_PORTS; p++) if (oot_first[p] != 3'd7 || oot_last[p] != 3'd0) return 0;
    return 1;
  endfunction

  function bit [31:0] sections();
    return {30'b0, sec_bkg, sec_aux};
  endfunction

  // Drawn only where a test asks, so the directed tests keep their stimulus
  function void randomize_aux();
    sec_aux = $urandom_range(0, 3) != 0;
    le_scan_ports = 8'($urandom);
    if ($urandom_range(0, 3) == 0) le_scan_ports = 8'hFF;
    for (int j = 0; j < TB_COINC; j++) begin
      coinc_a[j] = 5'($urandom);
      coinc_b[j] = $urandom_range(0, 3) == 0 ? coinc_a[j] : 5'($urandom);
    end
    for (int p = 0; p < TB_PORTS; p++) begin
      oot_first[p] = 3'($urandom);
      oot_last[p] = 3'($urandom);
      phase_offset[p] = $urandom_range(0, 5);
    end
    drift_edges = $urandom_range(0, 1);
  endfunction

  // Bunch trains of filled slots with an abort gap of empty ones at the orbit's end
  function void build_fill();
    fill = new[orbit_len];
    for (int b = 0; b < int'(orbit_len); b++) begin
      bit in_gap = b >= int'(orbit_len - abort_gap);
      bit train_hole = (train_gap != 0) && ((b % 16) >= 16 - int'(train_gap));
      fill[b] = !(in_gap || train_hole);
    end
  endfunction

  // Arrays are filled here because randomize() mishandles them on one of the simulators
  function void post_randomize();
    if (randomize_delays) begin
      for (int p = 0; p < TB_PORTS; p++) port_delay[p] = 6'($urandom_range(0, 63));
    end
    if (randomize_masks) begin
      for (int p = 0; p < TB_PORTS; p++) begin
        le_first[p] = 3'($urandom_range(0, 3));
        le_last[p] = 3'($urandom_range(le_first[p], 7));
        chan_mask[p] = 16'($urandom) | 16'h0F0F;
      end
      for (int g = 0; g < TB_GROUPS; g++) begin
        group_mask[g] = 16'hF << (4 * (g % 4));
        if ($urandom_range(0, 3) == 0) group_mask[g] = group_mask[g] | 16'($urandom);
        gain[g] = 16'($urandom_range(16'h3000, 16'h5000));
      end
      group_enable = $urandom | 32'h0101_0101;
    end
    for (int k = 0; k <= TB_MAX_K; k++) h[k] = 0;
    for (int k = 1; k <= int'(afterglow_k); k++) h[k] = 16'($urandom_range(0, 4000) >> (k > 8 ? 4 : 0));
    build_fill();
    apply_scan_nibble();
  endfunction

  function void port_delay_live_reset();
    foreach (port_delay_live[p]) port_delay_live[p] = 0;
  endfunction

  // True mean of visible interactions per group for one bunch, afterglow tail of a template included
  function real true_mu(int unsigned bunch, int unsigned template_index = 0);
    real mu = 0.0;
    real scale;
    real decay;
    int unsigned length;
    if (bunch >= fill.size()) return 0.0;
    glow_of(template_index, scale, decay, length);
    if (fill[bunch]) mu = real'(mu_milli) / 1000.0;
    for (int k = 1; k <= int'(length); k++) begin
      int unsigned source = (bunch + orbit_len - k) % orbit_len;
      if (source < fill.size() && fill[source]) mu += scale * real'(mu_milli) / 1000.0;
      scale *= decay;
    end
    return mu;
  endfunction

  function string describe();
    string text = $sformatf("L=%0d n=%0d K=%0d bc_offset=%0d chip_id=%0d mu=%0.3f enable=%08h strikes=%0d aux=%b bkg=%b scan=%02h drift=%b scan_mode=%b",
                            orbit_len, nibble_size, afterglow_k, bc_offset, chip_id,
                            real'(mu_milli) / 1000.0, group_enable, stray_strikes, sec_aux, sec_bkg, le_scan_ports,
                            drift_edges, scan_mode);
    if (!templates_at_reset()) text = $sformatf("%s templates=%08h_%08h", text, template_select_word(1), template_select_word(0));
    return text;
  endfunction

endclass
