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

    return errors;
  endfunction

endclass
