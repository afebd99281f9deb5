class ulm_model;

  ulm_cfg cfg;

  // TABLES
  int unsigned log_table[257];
  int unsigned recip_table[33];

  // STRAY MASK STATE
  bit [31:0] stray_mask;
  int unsigned stray_count[TB_GROUPS];

  // COEFFICIENT STORE
  // The words the block holds, written through the command line since the last hardware reset or
  // self-test. A model built without an environment takes them from the settings instead.
  bit store_used;
  bit [15:0] store_h[TB_MAX_K + 1];
  bit [15:0] store_template[1:TB_TEMPLATES-1][TB_MAX_K + 1];
  bit [15:0] store_gain[TB_GROUPS];
  bit store_fill[TB_NUM_SLOTS];
  bit [1:0] held_sel[TB_GROUPS];  // TEMPLATE_SELECT as the block holds it, with store_used

  // SNAPSHOTS
  // The selection is taken when a nibble's readout starts and the templates when its correction
  // starts, so a nibble predicted again keeps the ones it took.
  int selection_nibble = -1;
  int taps_nibble = -1;
  bit [15:0] taps[TB_TEMPLATES][TB_MAX_K + 1];

  // FRONT-END STATE
  bit port_error[TB_PORTS];
  bit port_eligible[TB_PORTS];
  bit [15:0] prev_bin7[TB_PORTS];
  int unsigned group_oot[TB_GROUPS];  // oot[g] of the last crossing through the front end

  // RESULTS OF THE LAST PROCESSED NIBBLE
  int unsigned raw[];
  bit untrusted[];
  int signed mu_c_prime[];
  int unsigned class_n[][TB_TEMPLATES];  // valid groups of each template class per bunch
  int unsigned class_a[][TB_TEMPLATES];  // their rounded mean, raw mu where the class is empty
  int signed series_c[TB_TEMPLATES][];  // pass-final value of each series
  bit [1:0] selection[TB_GROUPS];  // taken at the start of the last readout
  int signed corrected[];
  int signed pedestal;
  bit [31:0] valid_mask;
  int unsigned mu_integral[TB_GROUPS];
  int unsigned hit_integral[TB_GROUPS];
  int unsigned saturated_count;
  int unsigned excluded_count;
  bit [31:0] excluded_first;

  function new(ulm_cfg settings);
    cfg = settings;
    build_tables();
    reset_state();
    clear_coefficients();
  endfunction

  function void build_tables();
    for (int i = 0; i <= 256; i++) log_table[i] = $rtoi(65536.0 * $ln(1.0 + real'(i) / 256.0) + 0.5);
    recip_table[0] = 0;
    for (int c = 1; c <= 32; c++) recip_table[c] = $rtoi(65536.0 / real'(c) + 0.5);
  endfunction

  // Hardware reset, soft reset and run start
  function void reset_state();
    stray_mask = '0;
    foreach (stray_count[g]) stray_count[g] = 0;
  endfunction

  // Hardware reset
  function void reset_selection();
    foreach (held_sel[g]) held_sel[g] = 0;
    selection_nibble = -1;
    taps_nibble = -1;
  endfunction

  function void take_templates();
    for (int t = 0; t < TB_TEMPLATES; t++) begin
      for (int k = 0; k <= TB_MAX_K; k++) taps[t][k] = template_h(t, k);
    end
  endfunction

  function bit [15:0] tap(int unsigned template_index, int unsigned k);
    return taps_nibble >= 0 ? taps[template_index][k] : template_h(template_index, k);
  endfunction

  // Hardware reset and self-test
  function void clear_coefficients();
    foreach (store_h[k]) store_h[k] = '0;
    for (int t = 1; t < TB_TEMPLATES; t++) foreach (store_template[t][k]) store_template[t][k] = '0;
    foreach (store_gain[g]) store_gain[g] = '0;
    foreach (store_fill[b]) store_fill[b] = 0;
  endfunction

  function void write_coefficient(bit [9:0] addr, bit [31:0] data);
    if (addr >= REG_COEF_H && addr < REG_COEF_H + 64) begin
      store_h[2*(addr-REG_COEF_H)+1] = data[15:0];
      store_h[2*(addr-REG_COEF_H)+2] = data[31:16];
    end else if (addr >= REG_COEF_GAIN && addr < REG_COEF_GAIN + 16) begin
      store_gain[2*(addr-REG_COEF_GAIN)] = data[15:0];
      store_gain[2*(addr-REG_COEF_GAIN)+1] = data[31:16];
    end else if (addr >= REG_COEF_FILL && addr < REG_COEF_FILL + TB_NUM_SLOTS / 32) begin
      for (int j = 0; j < 32; j++) store_fill[32*(addr-REG_COEF_FILL)+j] = data[j];
    end else if (addr >= REG_COEF_HT1 && addr < REG_COEF_HT3 + 64) begin
      int unsigned t = 1 + (addr - REG_COEF_HT1) / 64;
      int unsigned i = (addr - REG_COEF_HT1) % 64;
      store_template[t][2*i+1] = data[15:0];
      store_template[t][2*i+2] = data[31:16];
    end
  endfunction

  function void write_selection(bit [9:0] addr, bit [31:0] data);
    for (int j = 0; j < 16; j++) held_sel[16*(addr-REG_TEMPLATE_SELECT0)+j] = data[2*j+:2];
  endfunction

  function bit [15:0] h(int unsigned k);
    return store_used ? store_h[k] : cfg.h[k];
  endfunction

  function bit [15:0] template_h(int unsigned template_index, int unsigned k);
    if (template_index == 0) return h(k);
    return store_used ? store_template[template_index][k] : cfg.h_template[template_index][k];
  endfunction

  function bit [1:0] template_of(int unsigned group);
    return store_used ? held_sel[group] : cfg.template_sel[group];
  endfunction

  function bit [15:0] gain(int unsigned group);
    return store_used ? store_gain[group] : cfg.gain[group];
  endfunction

  function bit filled(int unsigned bunch);
    if (store_used) return store_fill[bunch];
    return bunch < cfg.fill.size() && cfg.fill[bunch];
  endfunction

  function void reset_front_end();
    for (int p = 0; p < TB_PORTS; p++) begin
      port_error[p] = 1;
      port_eligible[p] = 0;
      prev_bin7[p] = '0;
    end
  endfunction

  // LOG AND GAIN
  function int unsigned log_mu(int unsigned n0, int unsigned nibble_size);
    int unsigned e;
    int unsigned mant;
    int unsigned index;
    int unsigned frac;
    longint lq;
    longint d;
    if (n0 == 0) return MU_SAT;
    e = $clog2(n0 + 1) - 1;
    mant = (n0 << (12 - e)) & 13'h1FFF;
    index = (mant >> 4) & 8'hFF;
    frac = mant & 4'hF;
    lq = longint'(e) * LN2_Q16 + log_table[index]
       + (((longint'(log_table[index+1]) - log_table[index]) * frac + 8) >>> 4);
    d = longint'(nibble_size) * LN2_Q16 - lq;
    if (d < 0) d = 0;
    return int'((d + 8) >>> 4);
  endfunction

  function int unsigned gain_mu(int unsigned mu, int unsigned n0, int unsigned gain);
    longint product;
    if (n0 == 0) return MU_SAT;
    product = (longint'(mu) * gain + 8192) >>> 14;
    return product > MU_SAT ? MU_SAT : int'(product);
  endfunction

  static function int signed sat20(longint value);
    if (value > 524287) return 524287;
    if (value < -524288) return -524288;
    return int'(value);
  endfunction

  static function int signed sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // FRONT END
  // One context crossing: port data after the delay line, returns the 32 group counts.
  function void front_end(input int unsigned bunch, input bit first_of_nibble,
                          input bit [TB_HIT_W-1:0] hits[TB_PORTS], input bit [TB_TAG_W-1:0] tag[TB_PORTS],
                          input bit parity[TB_PORTS], output int unsigned counts[TB_GROUPS],
                          output bit [TB_PORTS-1:0] error_now, output bit [TB_PORTS-1:0] parity_fail,
                          output bit [TB_PORTS-1:0] tag_fail, output int unsigned le_count[TB_BINS],
                          output bit [TB_COINC-1:0] coinc, output int unsigned oot_count);
    foreach (le_count[k]) le_count[k] = 0;
    oot_count = 0;
    for (int p = 0; p < TB_PORTS; p++) begin
      bit parity_good = ((^hits[p]) ^ (^tag[p]) ^ parity[p]) == 1'b0;
      bit tag_good = tag[p] == TB_TAG_W'(bunch);
      bit good = parity_good && tag_good;
      bit clear_edge = first_of_nibble;
      bit [TB_HIT_W-1:0] data;
      bit [15:0] edge_hit = '0;
      bit [15:0] oot_hit = '0;
      parity_fail[p] = port_eligible[p] && !parity_good;
      tag_fail[p] = port_eligible[p] && !tag_good;
      if (!good) port_error[p] = 1;
      else if (port_error[p] && port_eligible[p] && bunch == 0 && tag[p] == 0) begin
        port_error[p] = 0;
        clear_edge = 1;
      end
      error_now[p] = port_error[p];
      data = '0;
      if (!port_error[p]) begin
        for (int ch = 0; ch < TB_CHANNELS; ch++) begin
          if (cfg.chan_mask[p][ch]) data[8*ch+:8] = hits[p][8*ch+:8];
        end
      end
      for (int ch = 0; ch < TB_CHANNELS; ch++) begin
        bit previous = clear_edge ? 1'b0 : prev_bin7[p][ch];
        int first_edge = -1;
        bit out_of_time = 0;
        for (int bin = 0; bin < TB_BINS; bin++) begin
          bit cur = data[8*ch+bin];
          if (cur && !previous) begin
            if (bin >= cfg.le_first[p] && bin <= cfg.le_last[p]) edge_hit[ch] = 1;
            if (bin >= cfg.oot_first[p] && bin <= cfg.oot_last[p]) out_of_time = 1;
            if (first_edge < 0) first_edge = bin;
          end
          previous = cur;
        end
        prev_bin7[p][ch] = data[8*ch+7];
        if (first_edge >= 0 && cfg.le_scan_ports[p]) le_count[first_edge]++;
        if (out_of_time) begin
          oot_count++;
          oot_hit[ch] = 1;
        end
      end
      for (int j = 0; j < TB_GROUPS_PER_PORT; j++) begin
        counts[4*p+j] = $countones(edge_hit & cfg.group_mask[4*p+j]);
        group_oot[4*p+j] = $countones(oot_hit & cfg.group_mask[4*p+j]);
      end
    end
    for (int j = 0; j < TB_COINC; j++) coinc[j] = counts[cfg.coinc_a[j]] != 0 && counts[cfg.coinc_b[j]] != 0;
  endfunction

  // NIBBLE PROCESSING
  function bit word_excluded(ulm_nibble nib, int unsigned bunch, int unsigned port);
    int unsigned n = 1 << nib.nibble_size;
    if (nib.status[bunch*TB_PORTS+port] inside {ECC_UNCORR, ECC_POISON}) return 1;
    for (int j = 0; j < TB_GROUPS_PER_PORT; j++) begin
      int unsigned index = bunch * TB_GROUPS + port * TB_GROUPS_PER_PORT + j;
      longint n0 = nib.zc[index];
      longint hit = n - n0;
      if (n0 > n) return 1;
      if (nib.hs[index] < hit || nib.hs[index] > 16 * hit) return 1;
    end
    return 0;
  endfunction

  // Raw mu, integrals and the stray update; the update is made even for a dropped nibble
  function void process_readout(ulm_nibble nib);
    int unsigned length = nib.orbit_len;
    bit [TB_PORTS-1:0] port_excluded = '0;
    bit [31:0] clean;
    int unsigned clean_count = 0;
    longint mu_sum[TB_GROUPS];
    longint hit_sum[TB_GROUPS];

    nib.stray_mask_before = stray_mask;
    foreach (stray_count[g]) nib.stray_count_before[g] = stray_count[g];
    raw = new[length];
    untrusted = new[length];
    class_n = new[length];
    class_a = new[length];
    if (selection_nibble != int'(nib.number)) begin
      foreach (selection[g]) selection[g] = template_of(g);
      selection_nibble = nib.number;
    end
    saturated_count = 0;
    excluded_count = 0;
    excluded_first = '0;
    valid_mask = '0;
    for (int g = 0; g < TB_GROUPS; g++) begin
      bit nibble_valid = cfg.group_enable[g] && !stray_mask[g] && !nib.port_flags[g/4] && !nib.nib_bad;
      valid_mask[g] = nibble_valid;
      mu_sum[g] = 0;
      hit_sum[g] = 0;
    end

    for (int b = 0; b < int'(length); b++) begin
      bit excluded[TB_PORTS];
      longint sum = 0;
      int unsigned used = 0;
      longint class_sum[TB_TEMPLATES];
      bit saturated_here;
      untrusted[b] = 0;
      foreach (class_sum[t]) begin
        class_sum[t] = 0;
        class_n[b][t] = 0;
      end
      for (int p = 0; p < TB_PORTS; p++) begin
        excluded[p] = word_excluded(nib, b, p);
        if (excluded[p]) begin
          if (excluded_count == 0) excluded_first = {1'b1, 15'b0, 3'(p), 1'b0, 12'(b)};
          port_excluded[p] = 1;
          excluded_count++;
        end
      end
      saturated_here = 0;
      for (int g = 0; g < TB_GROUPS; g++) begin
        int unsigned index = b * TB_GROUPS + g;
        int unsigned n0 = nib.zc[index];
        int unsigned mu_g = gain_mu(log_mu(n0, nib.nibble_size), n0, gain(g));
        if (!excluded[g/4]) begin
          mu_sum[g] += mu_g;
          hit_sum[g] += nib.hs[index];
        end
        // A gain that failed parity leaves its value out and makes the bunch untrusted
        if (g == nib.gain_group && b >= nib.gain_bunch) begin
          untrusted[b] = 1;
          continue;
        end
        if (valid_mask[g]) begin
          if (excluded[g/4] || n0 == 0) begin
            untrusted[b] = 1;
            if (!excluded[g/4]) saturated_here = 1;
          end else begin
            sum += mu_g;
            used++;
            class_sum[selection[g]] += mu_g;
            class_n[b][selection[g]]++;
          end
        end
      end
      // one count per bunch with a saturated group left out
      if (saturated_here) saturated_count++;
      raw[b] = mean_mu(sum, used);
      foreach (class_sum[t]) class_a[b][t] = class_n[b][t] == 0 ? raw[b] : mean_mu(class_sum[t], class_n[b][t]);
    end

    for (int g = 0; g < TB_GROUPS; g++) begin
      mu_integral[g] = nib.mu_poison[g] || nib.gain_group == g ? INT_POISON : 32'(mu_sum[g]);
      hit_integral[g] = nib.gain_group == g ? INT_POISON : 32'(hit_sum[g]);
    end

    // Stray update
    for (int g = 0; g < TB_GROUPS; g++) begin
      clean[g] = cfg.group_enable[g] && !nib.port_flags[g/4] && !port_excluded[g/4] && !nib.nib_bad &&
                 !nib.mu_poison[g] && nib.gain_group != g;
      if (clean[g]) clean_count++;
    end
    if (clean_count >= ((cfg.stray_min_clean > 1) ? cfg.stray_min_clean : 1)) begin
      int unsigned values[$];
      longint median;
      longint band;
      for (int g = 0; g < TB_GROUPS; g++) if (clean[g]) values.push_back(mu_integral[g]);
      values.sort();
      median = values[(clean_count-1)>>1];
      band = (median * cfg.stray_frac) >>> 8;
      for (int g = 0; g < TB_GROUPS; g++) begin
        longint distance;
        bit in_band;
        if (!clean[g] || cfg.stray_strikes == 0) continue;
        distance = longint'(mu_integral[g]) - median;
        if (distance < 0) distance = -distance;
        in_band = distance <= band;
        if (!stray_mask[g]) begin
          if (in_band) stray_count[g] = 0;
          else if (stray_count[g] + 1 == cfg.stray_strikes) begin
            stray_mask[g] = 1;
            stray_count[g] = 0;
          end else stray_count[g]++;
        end else begin
          if (!in_band) stray_count[g] = 0;
          else if (stray_count[g] + 1 == cfg.stray_strikes) begin
            stray_mask[g] = 0;
            stray_count[g] = 0;
          end else stray_count[g]++;
        end
      end
    end
  endfunction

  // Rounded mean of `count` gain-corrected values, as raw mu is formed
  function int unsigned mean_mu(longint sum, int unsigned count);
    longint scaled;
    if (count == 0) return 0;
    scaled = (sum * recip_table[count > 32 ? 32 : count] + 32768) >>> 16;
    return scaled > MU_SAT ? MU_SAT : int'(scaled);
  endfunction

  // TEMPLATE CLASSES
  // Class values of a bunch. Without class values (a model fed raw mu alone) every group is taken
  // to be on template 0 with none valid, which gives the single-series result.
  function int unsigned class_count(int unsigned bunch, int unsigned template_index);
    return bunch < class_n.size() ? class_n[bunch][template_index] : 0;
  endfunction

  function int unsigned class_value(int unsigned bunch, int unsigned template_index);
    return bunch < class_a.size() ? class_a[bunch][template_index] : raw[bunch];
  endfunction

  // A series only some bunch takes is run; series 0 is always run for the bunches without a valid group
  function bit series_used(int unsigned length, int unsigned template_index);
    if (template_index == 0) return 1;
    for (int b = 0; b < int'(length); b++) if (class_count(b, template_index) != 0) return 1;
    return 0;
  endfunction

  // y_t[s] = A_t[s mod L] - sum h_t[k] y_t[s-k] over every pass, then the pass-final value
  function void run_series(int unsigned template_index, int unsigned length, int unsigned k_terms);
    int unsigned passes = 1 + (k_terms + length - 1) / length;
    int signed y[];
    y = new[passes * length];
    for (int s = 0; s < int'(passes * length); s++) begin
      longint acc = 0;
      int last_k = (int'(k_terms) < s) ? int'(k_terms) : s;
      for (int k = 1; k <= last_k; k++) acc += longint'(tap(template_index, k)) * y[s-k];
      y[s] = sat20(longint'(class_value(s % length, template_index)) - ((acc + 32768) >>> 16));
    end
    series_c[template_index] = new[length];
    for (int b = 0; b < int'(length); b++) begin
      series_c[template_index][b] = sat16((longint'(y[(passes-1)*length+b]) + 1) >>> 1);
    end
  endfunction

  // No valid group takes series 0, one class its own series, several the count-weighted mean
  function int signed combine(int unsigned bunch);
    int unsigned total = 0;
    int unsigned classes = 0;
    int last = 0;
    longint weighted = 0;
    for (int t = 0; t < TB_TEMPLATES; t++) begin
      int unsigned n = class_count(bunch, t);
      if (n == 0) continue;
      total += n;
      classes++;
      last = t;
      weighted += longint'(n) * series_c[t][bunch];
    end
    if (classes == 0) return series_c[0][bunch];
    if (classes == 1) return series_c[last][bunch];
    return sat16((weighted * longint'(recip_table[total > 32 ? 32 : total]) + 32768) >>> 16);
  endfunction

  // Template classes holding a valid group at a bunch, for coverage
  function int unsigned classes_at(int unsigned bunch);
    int unsigned classes = 0;
    for (int t = 0; t < TB_TEMPLATES; t++) if (class_count(bunch, t) != 0) classes++;
    return classes;
  endfunction

  // AFTERGLOW AND PEDESTAL
  function void correct(int unsigned length, int unsigned k_terms);
    longint sum = 0;
    int unsigned count = 0;

    for (int t = 0; t < TB_TEMPLATES; t++) begin
      if (series_used(length, t)) run_series(t, length, k_terms);
      else series_c[t] = new[0];
    end
    mu_c_prime = new[length];
    for (int b = 0; b < int'(length); b++) mu_c_prime[b] = combine(b);

    for (int b = 0; b < int'(length); b++) begin
      if (!filled(b)) begin
        sum += mu_c_prime[b];
        count++;
      end
    end
    if (count == 0) pedestal = 0;
    else begin
      longint magnitude = sum < 0 ? -sum : sum;
      longint rounded = (2 * magnitude + count) / (2 * count);
      pedestal = int'(sum < 0 ? -rounded : rounded);
    end
    corrected = new[length];
    for (int b = 0; b < int'(length); b++) corrected[b] = sat16(longint'(mu_c_prime[b]) - pedestal);
  endfunction

  // RECORD
  function ulm_expected_record build_record(ulm_nibble nib);
    ulm_expected_record rec = new();
    int unsigned length = nib.orbit_len;
    ulm_error_map map;
    bit [31:0] crc;

    rec.number = nib.number;
    rec.optional = nib.optional;
    rec.words.push_back({8'(REC_FORMAT_TAG), 4'(REC_VERSION), 3'b0, cfg.chip_id, 10'b0, nib.sec_bkg, nib.sec_aux});
    rec.words.push_back(nib.number);
    rec.words.push_back(nib.first_orbit);
    rec.words.push_back({8'(cfg.afterglow_k), 4'b0, 4'(nib.nibble_size), 3'b0, 13'(length)});
    rec.words.push_back(valid_mask);
    rec.words.push_back(nib.skip_count);
    rec.words.push_back(32'(pedestal));
    for (int i = 0; i < REC_HEADER_WORDS; i++) rec.care.push_back('1);
    if (nib.ag_parity || nib.gain_group >= 0) rec.care[6] = '0;
    map = record_map(nib);
    for (int i = 0; i < REC_MAP_WORDS; i++) begin
      rec.words.push_back(map.words[i]);
      rec.care[REC_MAP_FIRST+i] = map.care[i];
    end
    rec.words.push_back(record_scan(nib, map));
    rec.care[REC_SCAN_WORD][SCAN_UNCERTAIN_BIT] = map.uncertain_care;
    if (nib.header_word >= 0) rec.care[nib.header_word] = '0;

    for (int b = 0; b < int'(length); b++) begin
      bit [31:0] care = '1;
      if (nib.ag_parity || nib.gain_group >= 0) care[31:16] = '0;
      if (nib.in_gain_window(b)) care[15:0] = '0;
      rec.words.push_back({16'(corrected[b]), 16'(raw[b])});
      rec.care.push_back(care);
    end
    for (int w = 0; w < int'((length + 31) / 32); w++) begin
      bit [31:0] flags = '0;
      bit [31:0] care = '1;
      for (int i = 0; i < 32; i++) begin
        int b = 32 * w + i;
        if (b >= int'(length)) continue;
        flags[i] = untrusted[b] || w == nib.bitmap_word;
        // The first bunch that reads the struck gain is known only within a window
        if (nib.in_gain_window(b)) care[i] = 0;
      end
      rec.words.push_back(flags);
      rec.care.push_back(care);
    end
    for (int g = 0; g < TB_GROUPS; g++) begin
      rec.words.push_back(nib.integral_word == 2 * g ? INT_POISON : mu_integral[g]);
      rec.words.push_back(nib.integral_word == 2 * g + 1 ? INT_POISON : hit_integral[g]);
      rec.care.push_back(nib.counts_unknown ? 32'h0 : 32'hFFFF_FFFF);
      rec.care.push_back(nib.counts_unknown ? 32'h0 : 32'hFFFF_FFFF);
    end
    if (nib.sec_aux) aux_section(nib, rec);
    if (nib.sec_bkg) begin
      for (int g = 0; g < TB_GROUPS; g++) begin
        rec.words.push_back(nib.bkg_word(g));
        rec.care.push_back(nib.counts_unknown ? 32'h0 : 32'hFFFF_FFFF);
      end
    end
    rec.words.push_back('0);
    rec.words.push_back({1'b0, nib.header_word >= 0, nib.integral_word >= 0, nib.sec_bkg && nib.bkg_slot_poison != 0,
                         28'b0});
    rec.care.push_back('1);
    rec.care.push_back('1);
    crc = ulm_crc32::of_words(rec.words, rec.words.size());
    rec.words.push_back(crc);
    rec.care.push_back(rec.all_cared() && !nib.counts_unknown ? 32'hFFFF_FFFF : 32'h0);
    rec.ends_early = nib.ends_early;
    return rec;
  endfunction

  // MAPS
  static function int unsigned saturate(int unsigned value, int unsigned maximum);
    return value > maximum ? maximum : value;
  endfunction

  // The map of the nibble's own events. Without `readout` it holds the events of its crossings alone,
  // as they stand while the nibble runs; with it the events of its readout as well, from the results
  // of the last process_readout.
  function ulm_error_map own_map(ulm_nibble nib, bit readout);
    ulm_error_map map = new();
    int unsigned sbe = nib.hist_sbe + (readout ? nib.readout_sbe : 0);
    map.words[0] = {nib.port_errors, nib.port_tag_errors, nib.bcr_flags, nib.strobe_flag, nib.nib_bad,
                    nib.timeout_flag, nib.parity_flag, 8'(saturate(nib.bcr_count, 255))};
    map.words[1] = nib.jump_pos;
    map.words[2] = {16'(readout ? saturate(nib.hist_dbe, 16'hFFFF) : 0), 16'(saturate(sbe, 16'hFFFF))};
    map.words[8] = {16'(saturate(nib.aux_dbe, 16'hFFFF)), 16'(saturate(nib.aux_sbe, 16'hFFFF))};
    map.words[9] = nib.aux_first;
    if (readout) begin
      int unsigned aux_dbe;
      int unsigned aux_sbe;
      bit [31:0] aux_first;
      map.words[3] = nib.hist_first;
      map.words[4] = {16'(saturate(saturated_count, 16'hFFFF)), 16'(saturate(excluded_count, 16'hFFFF))};
      map.words[5] = excluded_first;
      map.words[7] = {19'b0, nib.ag_parity, 12'b0};
      nib.aux_map(aux_dbe, aux_sbe, aux_first);
      map.words[8] = {16'(aux_dbe), 16'(aux_sbe)};
      map.words[9] = aux_first;
    end
    foreach (map.care[i]) map.care[i] = nib.map_care[i];
    map.uncertain = nib.uncertain_event;
    return map;
  endfunction

  // The map that the nibble's record carries: the held map it took over, if any, and its own events
  function ulm_error_map record_map(ulm_nibble nib);
    ulm_error_map map;
    if (nib.inherited != null) map = nib.inherited.copy();
    else map = new();
    if (nib.own == null) nib.own = own_map(nib, 1);
    map.add(nib.own);
    map.uncertain = nib.scan_word[SCAN_UNCERTAIN_BIT] || map.uncertain;
    map.uncertain_care = nib.inherited == null || nib.inherited.uncertain_care || nib.scan_word[SCAN_UNCERTAIN_BIT];
    return map;
  endfunction

  function bit [31:0] record_scan(ulm_nibble nib, ulm_error_map map);
    bit [31:0] word = nib.scan_word;
    if (map.uncertain && word[SCAN_FLAG_BIT]) word[SCAN_UNCERTAIN_BIT] = 1;
    return word;
  endfunction

  // Map and scan word of an expected record replaced, and its CRC formed again
  function void apply_map(ulm_expected_record rec, ulm_error_map map, bit [31:0] scan);
    int unsigned last = rec.words.size() - 1;
    bit crc_care = rec.care[last] != '0;
    for (int i = 0; i < REC_MAP_WORDS; i++) begin
      rec.words[REC_MAP_FIRST+i] = map.words[i];
      rec.care[REC_MAP_FIRST+i] = map.care[i];
    end
    rec.words[REC_SCAN_WORD] = scan;
    rec.care[REC_SCAN_WORD][SCAN_UNCERTAIN_BIT] = map.uncertain_care;
    rec.words[last] = ulm_crc32::of_words(rec.words, last);
    rec.care[last] = '0;
    crc_care = crc_care && rec.all_cared();
    rec.care[last] = crc_care ? '1 : '0;
  endfunction

  // Eight words per bunch: the bins as one 160-bit value, the pair counts, then status and oot
  function void aux_section(ulm_nibble nib, ulm_expected_record rec);
    for (int b = 0; b < int'(nib.orbit_len); b++) begin
      bit [159:0] bin_bits = '0;
      bit [1:0] state = nib.aux_readout_status(b);
      bit [31:0] care = (nib.aux_care[b] && !nib.counts_unknown) ? '1 : '0;
      for (int k = 0; k < TB_BINS; k++) bin_bits[20*k+:20] = 20'(nib.aux_bin[b*TB_BINS+k]);
      for (int i = 0; i < 5; i++) rec.words.push_back(bin_bits[32*i+:32]);
      rec.words.push_back({3'b0, 13'(nib.aux_coinc[b*TB_COINC+1]), 3'b0, 13'(nib.aux_coinc[b*TB_COINC])});
      rec.words.push_back({3'b0, 13'(nib.aux_coinc[b*TB_COINC+3]), 3'b0, 13'(nib.aux_coinc[b*TB_COINC+2])});
      rec.words.push_back({state, 10'b0, 20'(nib.aux_oot[b])});
      for (int i = 0; i < REC_AUX_WORDS - 1; i++) rec.care.push_back(care);
      rec.care.push_back(nib.counts_unknown ? 32'h0 : 32'hFFFF_FFFF);
    end
  endfunction

  function ulm_expected_record finish_nibble(ulm_nibble nib);
    process_readout(nib);
    nib.own = own_map(nib, 1);
    if (nib.dropped) return null;
    if (taps_nibble != int'(nib.number)) begin
      take_templates();
      taps_nibble = nib.number;
    end
    correct(nib.orbit_len, cfg.afterglow_k);
    return build_record(nib);
  endfunction

  // Put back the stray state from before this nibble's update, so its readout can be predicted again
  function void undo_stray_update(ulm_nibble nib);
    stray_mask = nib.stray_mask_before;
    foreach (stray_count[g]) stray_count[g] = nib.stray_count_before[g];
  endfunction

  // Stray update of a finished nibble made again with more groups out of its clean set, or skipped.
  // The readout runs on a copy, so the nibble itself keeps its flags.
  function void redo_stray_update(ulm_nibble nib, bit [TB_PORTS-1:0] ports_out, bit [31:0] poisoned,
                                  bit all_invalid, bit skip);
    ulm_nibble copy;
    undo_stray_update(nib);
    if (skip) return;
    copy = new nib;
    copy.port_flags |= ports_out;
    copy.mu_poison |= poisoned;
    copy.nib_bad |= all_invalid;
    process_readout(copy);
  endfunction

  // TEMPLATE SERIES FAULTS
  // The combined value of a bunch takes series t when a valid group selects t, and series 0 when no
  // group is valid. Call after process_readout of the nibble.
  function bit series_taken(int unsigned bunch, int unsigned template_index);
    return class_count(bunch, template_index) != 0 || template_index == 0 && classes_at(bunch) == 0;
  endfunction

  // Bunches marked by the failed series of the nibble. Returns whether an empty bunch is among them,
  // which makes the pedestal untrusted.
  function bit series_marks(ulm_nibble nib, output bit marked[]);
    bit pedestal_marked = 0;
    marked = new[nib.orbit_len];
    for (int b = 0; b < int'(nib.orbit_len); b++) begin
      marked[b] = 0;
      for (int t = 0; t < TB_TEMPLATES; t++) if (nib.series_bad[t] && series_taken(b, t)) marked[b] = 1;
      if (marked[b] && !filled(b)) pedestal_marked = 1;
    end
    return pedestal_marked;
  endfunction

  // Series marks and the class RAM and slot word errors of the last pass, put into a record built by
  // finish_nibble. The slot events go into map words 13 and 14, and the CRC is formed again.
  function void series_fault_record(ulm_nibble nib, ulm_expected_record rec, bit marked[]);
    int unsigned length = nib.orbit_len;
    int unsigned first_bit = REC_HEADER_WORDS + length;
    int first_dbe = -1;
    int unsigned dbe = 0;
    ulm_error_map map;
    for (int b = 0; b < int'(length); b++) begin
      bit wrong_raw = b == nib.slot_dbe_bunch;
      bit wrong_class = b == nib.class_dbe_bunch;
      if (wrong_raw || wrong_class) begin
        dbe++;
        if (first_dbe < 0) first_dbe = b;
      end
      if (marked[b] || wrong_raw || wrong_class) rec.words[first_bit+b/32][b%32] = 1'b1;
      if (marked[b]) rec.care[REC_HEADER_WORDS+b][31:16] = '0;
      if (wrong_raw) rec.care[REC_HEADER_WORDS+b] = '0;
    end

    // A class value read as decoded runs on through the recursion into the later bunches and the pedestal
    if (nib.class_dbe_bunch >= 0) begin
      rec.care[6] = '0;
      for (int b = 0; b < int'(length); b++) rec.care[REC_HEADER_WORDS+b][31:16] = '0;
    end

    map = record_map(nib);
    map.words[6] = {16'(saturate(dbe, 16'hFFFF)), 16'(saturate(nib.class_sbe, 16'hFFFF))};
    if (first_dbe >= 0) begin
      map.words[7][31] = 1'b1;
      map.words[7][11:0] = 12'(first_dbe);
    end
    apply_map(rec, map, record_scan(nib, map));
  endfunction

  static function int unsigned record_length(int unsigned length, bit sec_aux = 0, bit sec_bkg = 0);
    return REC_HEADER_WORDS + length + (length + 31) / 32 + 2 * TB_GROUPS + (sec_aux ? REC_AUX_WORDS * length : 0) +
           (sec_bkg ? REC_BKG_WORDS : 0) + REC_TRAILER_WORDS + 1;
  endfunction

endclass
