  // LOG REFERENCE
  // The table is rebuilt here from $ln, not taken from the generated RTL table.
  int reference[LOG_TABLE_SIZE+1];

  function automatic void build_reference();
    for (int i = 0; i <= LOG_TABLE_SIZE; i++) begin
      reference[i] = int'($floor(65536.0 * $ln(1.0 + real'(i) / real'(LOG_TABLE_SIZE)) + 0.5));
    end
  endfunction

  function automatic int model_mu(input int nsize, input int n0);
    int exponent;
    int mantissa;
    int index;
    int fraction;
    int log_q16;
    int distance;
    if (n0 == 0) return int'(MU_SAT);
    exponent = 0;
    while ((n0 >> (exponent + 1)) != 0) exponent++;
    mantissa = n0 << (12 - exponent);
    index = (mantissa >> 4) % 256;
    fraction = mantissa % 16;
    log_q16 = exponent * LN2_Q16 + reference[index]
        + (((reference[index+1] - reference[index]) * fraction + 8) >>> 4);
    distance = nsize * LN2_Q16 - log_q16;
    if (distance < 0) distance = 0;
    return (distance + 8) >>> 4;
  endfunction
