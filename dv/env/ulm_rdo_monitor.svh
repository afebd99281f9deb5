class ulm_rdo_monitor;

  ulm_nibble expected[$];
  ulm_nibble active;
  bit seen[];
  int unsigned seen_count;
  longint unsigned words_checked;
  longint unsigned mismatches;
  int unsigned readouts;
  int unsigned ecc_seen[4];

  function void start(bit [1:0] tag, bit [TB_PORTS-1:0] port_flags, bit nib_bad);
    // A readout whose end a test withheld is closed by the next start
    if (active != null && !active.readout_cut) begin
      mismatches++;
      $error("readout of nibble %0d started before the previous one ended, after %0d of %0d words", active.number,
             seen_count, active.orbit_len * TB_PORTS);
    end
    if (expected.size() == 0) begin
      mismatches++;
      $error("readout started with no nibble expected");
      return;
    end
    active = expected.pop_front();
    seen = new[active.orbit_len * TB_PORTS];
    seen_count = 0;
    if (tag != 2'(active.number)) begin
      mismatches++;
      $error("readout tag %0d, expected %0d for nibble %0d", tag, 2'(active.number), active.number);
    end
    if (!active.counts_unknown && port_flags != active.port_flags || nib_bad != active.nib_bad) begin
      mismatches++;
      $error("readout of nibble %0d: port flags %02h nib_bad %b, expected %02h %b", active.number,
             port_flags, nib_bad, active.port_flags, active.nib_bad);
    end
  endfunction

  function void word(int unsigned bunch, int unsigned port, bit [119:0] data, bit [1:0] ecc);
    int unsigned index;
    bit [1:0] status;
    if (active == null) begin
      mismatches++;
      $error("readout word outside a readout (bunch %0d port %0d)", bunch, port);
      return;
    end
    if (bunch >= active.orbit_len || port >= TB_PORTS) begin
      mismatches++;
      $error("readout word at bunch %0d port %0d is outside the orbit", bunch, port);
      return;
    end
    index = bunch * TB_PORTS + port;
    if (seen[index]) begin
      mismatches++;
      $error("readout word bunch %0d port %0d sent twice", bunch, port);
    end
    seen[index] = 1;
    seen_count++;
    words_checked++;
    ecc_seen[ecc]++;
    status = active.status[index];
    if (ecc != status && !active.counts_unknown) begin
      mismatches++;
      $error("readout nibble %0d bunch %0d port %0d: ECC status %0d, expected %0d", active.number,
             bunch, port, ecc, status);
    end
    if (status inside {ECC_UNCORR, ECC_POISON} || active.counts_unknown) return;
    if (data !== active.readout_word(bunch, port)) begin
      mismatches++;
      if (mismatches < 20) begin
        $error("readout nibble %0d bunch %0d port %0d: word %030h, expected %030h", active.number,
               bunch, port, data, active.readout_word(bunch, port));
      end
    end
  endfunction

  function void done();
    if (active == null) begin
      mismatches++;
      $error("readout done with no readout active");
      return;
    end
    if (seen_count != active.orbit_len * TB_PORTS && !active.readout_cut) begin
      mismatches++;
      $error("readout of nibble %0d delivered %0d words, expected %0d", active.number, seen_count,
             active.orbit_len * TB_PORTS);
    end
    readouts++;
    active = null;
  endfunction

  function void flush();
    expected.delete();
    active = null;
  endfunction

endclass
