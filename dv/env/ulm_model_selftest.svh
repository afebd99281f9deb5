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
    for (int n = 8; n <= 12; n++) begin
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

    errors += scoreboard_checks();
    return errors;
  endfunction

  // A record cut short by a sender fault, and the skip-count accounting between records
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
