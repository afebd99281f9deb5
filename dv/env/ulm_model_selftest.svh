class ulm_model_selftest;

  static function int unsigned run();
    int unsigned errors = 0;
    ulm_cfg cfg = new();
    ulm_model model;
    int signed expect_prime[4] = '{2176, -1088, 544, -272};
    int signed expect_corrected[4] = '{2040, -1224, 408, -408};

    // CRC check value
    if (ulm_crc32::of_string("123456789") != 32'hCBF43926) begin
      errors++;
      $error("CRC-32 of \"123456789\" is %08h", ulm_crc32::of_string("123456789"));
    end

    // Log table against ln
    model = new(cfg);
    if (model.log_table[0] != 0 || model.log_table[256] != LN2_Q16 || model.log_table[128] != 26573) begin
      errors++;
      $error("log table ends %0d %0d %0d", model.log_table[0], model.log_table[128], model.log_table[256]);
    end
    for (int n = NSIZE_SCAN_MIN; n <= NSIZE_MAX; n++) begin
      int unsigned previous = MU_SAT;
      for (int n0 = 1; n0 <= (1 << n); n0++) begin
        int unsigned mu = model.log_mu(n0, n);
        real exact = 4096.0 * (real'(n) * $ln(2.0) - $ln(real'(n0)));
        if (real'(mu) - exact > 2.0 || exact - real'(mu) > 2.0 || mu > previous) begin
          errors++;
          if (errors < 10) $error("log n=%0d N0=%0d: %0d, exact %f", n, n0, mu, exact);
        end
        previous = mu;
      end
    end
    if (model.log_mu(0, 8) != MU_SAT || model.log_mu(256, 8) != 0 || model.log_mu(128, 8) != 2839) begin
      errors++;
      $error("log spot values %0d %0d %0d", model.log_mu(0, 8), model.log_mu(256, 8), model.log_mu(128, 8));
    end
    if (model.gain_mu(2839, 128, 16'h8000) != 5678 || model.gain_mu(40000, 3, 16'hC000) != MU_SAT) begin
      errors++;
      $error("gain spot values %0d %0d", model.gain_mu(2839, 128, 16'h8000), model.gain_mu(40000, 3, 16'hC000));
    end

    // Afterglow and pedestal, L = 4, K = 1, h[1] = 0.5, one filled bunch of mu 1.0 and one empty after it
    cfg.orbit_len = 4;
    cfg.fill = new[4];
    cfg.fill = '{1, 1, 0, 0};
    for (int k = 0; k <= TB_MAX_K; k++) cfg.h[k] = 0;
    cfg.h[1] = 16'h8000;
    model.raw = new[4];
    model.raw = '{4096, 0, 0, 0};
    model.correct(4, 1);
    for (int b = 0; b < 4; b++) begin
      if (model.mu_c_prime[b] != expect_prime[b] || model.corrected[b] != expect_corrected[b]) begin
        errors++;
        $error("afterglow bunch %0d: %0d %0d, expected %0d %0d", b, model.mu_c_prime[b],
               model.corrected[b], expect_prime[b], expect_corrected[b]);
      end
    end
    if (model.pedestal != 136) begin
      errors++;
      $error("pedestal %0d, expected 136", model.pedestal);
    end

    errors += template_checks();
    errors += scoreboard_checks();
    errors += aux_checks();
    errors += bkg_checks();
    errors += decoder_checks();
    errors += merge_checks();
    return errors;
  endfunction

  // Two crossings of hand-made port words through the auxiliary values, then one record section
  // Class values and combination, L = 4 and K = 0, so that each series gives (A_t + 1) >> 1
  static function int unsigned template_checks();
    int unsigned errors = 0;
    ulm_cfg cfg = new();
    ulm_model model = new(cfg);
    int unsigned counts[4][TB_TEMPLATES] = '{'{0, 0, 0, 0}, '{0, 3, 0, 0}, '{1, 2, 0, 0}, '{0, 0, 2, 2}};
    int unsigned values[4][TB_TEMPLATES] = '{'{100, 100, 100, 100}, '{7, 201, 7, 7}, '{1001, 3001, 9, 9},
                                            '{13, 13, 8191, 4095}};
    int signed expect_prime[4] = '{50, 101, 1168, 3072};
    int signed pairs[3][4] = '{'{-3, 0, 1, 1}, '{-2, -3, 1, 1}, '{-2, 3, 1, 2}};
    int signed expect_pair[3] = '{-1, -2, 1};

    model.raw = new[4];
    model.raw = '{100, 7, 9, 13};
    model.class_n = new[4];
    model.class_a = new[4];
    foreach (counts[b]) begin
      model.class_n[b] = counts[b];
      model.class_a[b] = values[b];
    end
    model.correct(4, 0);
    foreach (expect_prime[b]) begin
      if (model.mu_c_prime[b] != expect_prime[b]) begin
        errors++;
        $error("combined value of bunch %0d: %0d, expected %0d", b, model.mu_c_prime[b], expect_prime[b]);
      end
    end

    // Negative sums round half up: -1.5 to -1, -2.5 to -2, 4/3 to 1
    foreach (pairs[i]) begin
      model.series_c[0] = '{pairs[i][0]};
      model.series_c[1] = '{pairs[i][1]};
      model.series_c[2] = '{0};
      model.series_c[3] = '{pairs[i][1]};
      model.class_n = new[1];
      model.class_a = new[1];
      model.class_n[0] = '{pairs[i][2], i == 1 ? 0 : pairs[i][3], 0, i == 1 ? 1 : 0};
      if (model.combine(0) != expect_pair[i]) begin
        errors++;
        $error("combination %0d: %0d, expected %0d", i, model.combine(0), expect_pair[i]);
      end
    end
    return errors;
  endfunction

  static function int unsigned aux_checks();
    int unsigned errors = 0;
    ulm_cfg cfg = new();
    ulm_model model = new(cfg);
    ulm_nibble nib = new(0, 0, 80, 8);
    ulm_expected_record rec;
    bit [TB_HIT_W-1:0] hits[TB_PORTS];
    bit [TB_TAG_W-1:0] tag[TB_PORTS];
    bit parity[TB_PORTS];
    int unsigned counts[TB_GROUPS];
    bit [TB_PORTS-1:0] error_now, parity_fail, tag_fail;
    int unsigned le_count[TB_BINS];
    bit [TB_COINC-1:0] coinc;
    int unsigned oot_count;
    int unsigned first;

    // Ports 0 and 1 live, port 1 left out of the bins, in-time window 1 to 4, out of time 6 to 7.
    // Pairs 2 and 3 keep their reset value, group 0 twice.
    cfg.le_scan_ports = 8'h01;
    for (int p = 0; p < TB_PORTS; p++) begin
      cfg.le_first[p] = 3'd1;
      cfg.le_last[p] = 3'd4;
      cfg.oot_first[p] = 3'd6;
      cfg.oot_last[p] = 3'd7;
      hits[p] = '0;
      tag[p] = '0;
    end
    cfg.coinc_a[0] = 0;
    cfg.coinc_b[0] = 4;
    cfg.coinc_a[1] = 1;
    cfg.coinc_b[1] = 1;
    model.reset_front_end();
    model.port_eligible[0] = 1;
    model.port_eligible[1] = 1;

    // Channel 0: edges at bins 2 and 6. Channel 5: bin 7 held over. Port 1 channel 0: edge at bin 3.
    hits[0][8*0+:8] = 8'b0100_0100;
    hits[0][8*5+:8] = 8'b1000_0000;
    hits[1][8*0+:8] = 8'b0000_1000;
    for (int p = 0; p < TB_PORTS; p++) parity[p] = (^hits[p]) ^ (^tag[p]);
    model.front_end(0, 1, hits, tag, parity, counts, error_now, parity_fail, tag_fail, le_count, coinc,
                    oot_count);
    if (le_count[2] != 1 || le_count[7] != 1 || le_count[3] != 0 || oot_count != 2 || coinc != 4'b1101) begin
      errors++;
      $error("selftest: first crossing gave bins 2:%0d 3:%0d 7:%0d, oot %0d, pairs %b", le_count[2], le_count[3],
             le_count[7], oot_count, coinc);
    end
    nib.add_aux(0, le_count, coinc, oot_count);

    // Channel 5 continues into bin 0 and has no edge; channel 1 has its first edge at bin 0
    foreach (hits[p]) hits[p] = '0;
    hits[0][8*5+:8] = 8'b0000_0001;
    hits[0][8*1+:8] = 8'b0011_0001;
    for (int p = 0; p < TB_PORTS; p++) begin
      tag[p] = 1;
      parity[p] = (^hits[p]) ^ (^tag[p]);
    end
    model.front_end(1, 0, hits, tag, parity, counts, error_now, parity_fail, tag_fail, le_count, coinc,
                    oot_count);
    if (le_count[0] != 1 || le_count[4] != 0 || oot_count != 0 || coinc != 4'b1100) begin
      errors++;
      $error("selftest: second crossing gave bins 0:%0d 4:%0d, oot %0d, pairs %b", le_count[0], le_count[4],
             oot_count, coinc);
    end
    nib.add_aux(1, le_count, coinc, oot_count);

    // Section words of bunch 0, and the length with the section
    nib.sec_aux = 1;
    model.raw = new[80];
    model.corrected = new[80];
    model.untrusted = new[80];
    rec = model.build_record(nib);
    first = REC_HEADER_WORDS + 80 + 3 + 2 * TB_GROUPS;
    if (rec.length() != 80 + 3 + 85 + 8 * 80 || rec.words[0][0] != 1 || rec.words[0][23:20] != 2 ||
        rec.words[first] != (32'd1 << 20 * 2) || rec.words[first+4] != (32'd1 << (20 * 7 - 128)) ||
        rec.words[first+5] != 32'd1 || rec.words[first+7] != 32'd2 || rec.words[first+8] != 32'd1) begin
      errors++;
      $error("selftest: record of %0d words, format %08h, bunch 0 section %08h %08h %08h %08h, bunch 1 %08h",
             rec.length(), rec.words[0], rec.words[first], rec.words[first+4], rec.words[first+5], rec.words[first+7],
             rec.words[first+8]);
    end
    if (ulm_model::record_length(4096, 0) != 4309 || ulm_model::record_length(4096, 1) != 37077) begin
      errors++;
      $error("selftest: record lengths %0d and %0d at L = 4096", ulm_model::record_length(4096, 0),
             ulm_model::record_length(4096, 1));
    end
    return errors;
  endfunction

  // Out-of-time counts per group from hand-made port words, then the background section of a record
  static function int unsigned bkg_checks();
    int unsigned errors = 0;
    ulm_cfg cfg = new();
    ulm_model model = new(cfg);
    ulm_nibble nib = new(0, 0, 80, 8);
    ulm_expected_record rec;
    bit [TB_HIT_W-1:0] hits[TB_PORTS];
    bit [TB_TAG_W-1:0] tag[TB_PORTS];
    bit parity[TB_PORTS];
    int unsigned counts[TB_GROUPS];
    bit [TB_PORTS-1:0] error_now, parity_fail, tag_fail;
    int unsigned le_count[TB_BINS];
    bit [TB_COINC-1:0] coinc;
    int unsigned oot_count;
    int unsigned first;
    int unsigned trailer;

    // Out-of-time window 5 to 7 on ports 0 and 1, port 3 keeps its empty reset window. Group 2 also
    // holds channels 0 to 3, channel 4 of port 0 is unused, and port 1 stays in error.
    for (int p = 0; p < TB_PORTS; p++) begin
      hits[p] = '0;
      tag[p] = '0;
    end
    cfg.oot_first[0] = 3'd5;
    cfg.oot_last[0] = 3'd7;
    cfg.oot_first[1] = 3'd5;
    cfg.oot_last[1] = 3'd7;
    cfg.group_mask[2] = 16'h0F0F;
    cfg.chan_mask[0] = 16'hFFEF;
    model.reset_front_end();
    model.port_eligible[0] = 1;
    model.port_eligible[3] = 1;

    // Port 0: channel 0 edge at bin 6, channel 1 at bin 2, channel 4 at bin 7, channel 9 at bin 5
    hits[0][8*0+:8] = 8'b0100_0000;
    hits[0][8*1+:8] = 8'b0000_0100;
    hits[0][8*4+:8] = 8'b1000_0000;
    hits[0][8*9+:8] = 8'b0010_0000;
    hits[1][8*0+:8] = 8'b0100_0000;
    hits[3][8*0+:8] = 8'b1000_0000;
    for (int p = 0; p < TB_PORTS; p++) parity[p] = (^hits[p]) ^ (^tag[p]);
    model.front_end(0, 1, hits, tag, parity, counts, error_now, parity_fail, tag_fail, le_count, coinc,
                    oot_count);
    if (model.group_oot[0] != 1 || model.group_oot[1] != 0 || model.group_oot[2] != 2 || model.group_oot[3] != 0 ||
        model.group_oot[4] != 0 || model.group_oot[12] != 0) begin
      errors++;
      $error("selftest: out-of-time counts of groups 0 to 4 and 12: %0d %0d %0d %0d %0d %0d", model.group_oot[0],
             model.group_oot[1], model.group_oot[2], model.group_oot[3], model.group_oot[4], model.group_oot[12]);
    end
    nib.add_bkg(model.group_oot);

    // Channel 0 has an edge at bin 0, outside the window, and channel 2 one at bin 5
    foreach (hits[p]) hits[p] = '0;
    hits[0][8*0+:8] = 8'b0000_0011;
    hits[0][8*2+:8] = 8'b1110_0000;
    for (int p = 0; p < TB_PORTS; p++) begin
      tag[p] = 1;
      parity[p] = (^hits[p]) ^ (^tag[p]);
    end
    model.front_end(1, 0, hits, tag, parity, counts, error_now, parity_fail, tag_fail, le_count, coinc,
                    oot_count);
    if (model.group_oot[0] != 1 || model.group_oot[2] != 1) begin
      errors++;
      $error("selftest: second crossing gave out-of-time counts %0d and %0d in groups 0 and 2", model.group_oot[0],
             model.group_oot[2]);
    end
    nib.add_bkg(model.group_oot);

    // The section after the integrals, a counter and a slot parity failure
    nib.sec_bkg = 1;
    nib.bkg_poison[5] = 1;
    nib.bkg_slot_poison[7] = 1;
    model.raw = new[80];
    model.corrected = new[80];
    model.untrusted = new[80];
    rec = model.build_record(nib);
    first = REC_HEADER_WORDS + 80 + 3 + 2 * TB_GROUPS;
    trailer = first + REC_BKG_WORDS;
    if (rec.length() != 80 + 3 + 85 + REC_BKG_WORDS || rec.words[0][1:0] != 2'b10 || rec.words[first] != 2 ||
        rec.words[first+1] != 0 || rec.words[first+2] != 3 || rec.words[first+5] != BKG_POISON ||
        rec.words[first+7] != BKG_POISON || rec.words[trailer+1] != 32'h1000_0000) begin
      errors++;
      $error("selftest: record of %0d words, format %08h, sums %0d %0d %0d %08h %08h, trailer 1 %08h", rec.length(),
             rec.words[0], rec.words[first], rec.words[first+1], rec.words[first+2], rec.words[first+5],
             rec.words[first+7], rec.words[trailer+1]);
    end
    nib.bkg_slot_poison = '0;
    nib.sec_aux = 1;
    rec = model.build_record(nib);
    first += REC_AUX_WORDS * 80;
    if (rec.words[0][1:0] != 2'b11 || rec.words[first] != 2 || rec.words[first+5] != BKG_POISON ||
        rec.words[first+7] != 0 || rec.words[rec.length()-2][28] != 0) begin
      errors++;
      $error("selftest: with both sections, sums %0d %08h %08h, trailer 1 %08h", rec.words[first], rec.words[first+5],
             rec.words[first+7], rec.words[rec.length()-2]);
    end
    if (ulm_model::record_length(4096, 0, 1) != 4341 || ulm_model::record_length(4096, 1, 1) != 37109) begin
      errors++;
      $error("selftest: record lengths %0d and %0d at L = 4096 with the background section",
             ulm_model::record_length(4096, 0, 1), ulm_model::record_length(4096, 1, 1));
    end
    return errors;
  endfunction

  // A record cut short by a sender fault, and the skip-count accounting between records
  // Every frame kind is accepted whole, and one flipped bit anywhere in it is flushed without
  // accepting a frame, with the guard ending in the idle after it
  static function int unsigned decoder_checks();
    int unsigned errors = 0;
    ulm_frame frames[$];
    frames.push_back(ulm_frame::fast(OPC_BCR));
    frames.push_back(ulm_frame::fast(OPC_NIBBLE_START));
    frames.push_back(ulm_frame::write(5'd3, 10'h012, 32'h0000_0004));
    frames.push_back(ulm_frame::read(5'd3, 10'h006));
    frames.push_back(ulm_frame::scan_step(16'hA5C3));
    foreach (frames[f]) begin
      for (int flip = -1; flip < int'(frames[f].length()); flip++) begin
        ulm_cmd_decoder decoder = new();
        int unsigned accepted = 0;
        int unsigned flushed = 0;
        repeat (IDLE_GUARD) void'(decoder.sample(1'b0));
        for (int i = 0; i < int'(frames[f].length()) + 2 * IDLE_GUARD; i++) begin
          bit value = i < int'(frames[f].length()) ? frames[f].bits[i] ^ (i == flip) : 1'b0;
          case (decoder.sample(value))
            DECODE_FRAME: accepted++;
            DECODE_FLUSH: flushed++;
            default: ;
          endcase
        end
        if (flip < 0 && (accepted != 1 || flushed != 0 || frames[f].opcode == OPC_STEP && decoder.done_step != 16'hA5C3) ||
            flip >= 0 && (accepted != 0 || flushed != 1) || decoder.state != ulm_cmd_decoder::DEC_READY) begin
          errors++;
          $error("selftest: frame %02h with bit %0d flipped: %0d accepted, %0d flushed", frames[f].opcode, flip,
                 accepted, flushed);
        end
      end
    end
    return errors;
  endfunction

  // Two maps merged by the rules of a reopened tag, with hand-worked words
  static function int unsigned merge_checks();
    int unsigned errors = 0;
    ulm_error_map held = new();
    ulm_error_map other = new();
    bit [31:0] expected[REC_MAP_WORDS] = '{32'h2301_C0FE, 32'h0000_0000, 32'hFFFF_0007, 32'h8000_4005,
                                           32'h0003_FFFF, 32'h8000_0010, 32'h0000_0000, 32'h80FF_1003,
                                           32'h0002_0001, 32'h8000_0009};
    held.words[0] = 32'h2100_8080;  // ports 0 and 5, early BCR, 128 BCR events
    held.words[2] = 32'hFFF0_0003;
    held.words[3] = 32'h8000_4005;  // port 2, bunch 5
    held.words[4] = 32'h0001_FFF0;
    held.words[5] = 32'h8000_0010;
    held.words[7] = 32'h80F0_1003;
    held.words[9] = 32'h8000_0009;
    other.words[0] = 32'h0201_407E;  // port 1, tag error on port 0, late BCR, 126 BCR events
    other.words[2] = 32'h0020_0004;
    other.words[3] = 32'h8000_6005;  // port 3, bunch 5
    other.words[4] = 32'h0002_0020;
    other.words[5] = 32'h8000_0011;
    other.words[7] = 32'h8020_0004;
    other.words[8] = 32'h0002_0001;
    other.words[9] = 32'h8000_000A;
    other.uncertain = 1;
    held.add(other);
    foreach (expected[i]) begin
      if (held.words[i] != expected[i] || held.care[i] != '1) begin
        errors++;
        $error("merged map word %0d: %08h care %08h, expected %08h", REC_MAP_FIRST + i, held.words[i], held.care[i],
               expected[i]);
      end
    end
    if (!held.uncertain) begin
      errors++;
      $error("merged map lost the step-uncertain bit");
    end

    // two jump positions are not ordered by the specification, and an unknown count stays unknown
    held = new();
    other = new();
    held.words[1] = 32'h0000_3004;
    other.words[1] = 32'h0000_1020;
    other.care[2][15:0] = '0;
    held.add(other);
    if (held.care[1] != '0 || held.care[2] != 32'hFFFF_0000) begin
      errors++;
      $error("merged map care of words 8 and 9: %08h %08h", held.care[1], held.care[2]);
    end
    return errors;
  endfunction

  static function int unsigned scoreboard_checks();
    int unsigned errors = 0;
    ulm_scoreboard board = new();
    ulm_expected_record rec;
    word_q_t words;

    rec = new();
    rec.number = 1;
    rec.ends_early = 1;
    for (int i = 0; i < 40; i++) begin
      rec.words.push_back(32'(i * 7919) ^ 32'h5A5A_0000);
      rec.care.push_back('1);
    end
    rec.words[1] = 1;
    board.add(rec);
    for (int i = 0; i < 20; i++) words.push_back(rec.words[i]);
    words.push_back(ulm_crc32::of_words(words, words.size()));
    board.note_fate(0, FATE_ABANDON);
    board.note_fate(1, FATE_DROP);
    board.check(words);
    if (board.errors != 0 || board.ended_early != 1) begin
      errors++;
      $error("selftest: a short record with a good CRC gave %0d errors, %0d ended early", board.errors,
             board.ended_early);
    end

    // Record 2 must carry skip count 1 for nibble 1
    rec = new();
    rec.number = 2;
    for (int i = 0; i < 8; i++) begin
      rec.words.push_back(i == 1 ? 32'd2 : (i == 5 ? 32'd1 : 32'(i)));
      rec.care.push_back('1);
    end
    board.add(rec);
    words.delete();
    foreach (rec.words[i]) words.push_back(rec.words[i]);
    words.push_back(ulm_crc32::of_words(words, words.size()));
    rec.words.push_back(words[words.size()-1]);
    rec.care.push_back('1);
    board.note_fate(2, FATE_RECORD);
    board.check(words);
    if (board.errors != 0 || board.matched != 1) begin
      errors++;
      $error("selftest: the record after a sender fault gave %0d errors, %0d matched", board.errors,
             board.matched);
    end

    return errors;
  endfunction

endclass
