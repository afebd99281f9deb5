class ulm_nibble;

  int unsigned number;
  int unsigned first_orbit;
  int unsigned orbit_len;
  int unsigned nibble_size;
  int unsigned orbits_seen;
  int unsigned crossings;
  longint first_crossing;
  bit [TB_PORTS-1:0] port_flags;
  bit nib_bad;
  bit [TB_PORTS-1:0] port_errors;  // parity or tag error seen in a run crossing
  bit [TB_PORTS-1:0] port_tag_errors;
  bit [3:0] bcr_flags;  // early, late, missing, jump
  int unsigned bcr_count;
  bit strobe_flag;
  bit [31:0] scan_word;  // record word 17
  int unsigned hist_dbe;
  int unsigned hist_sbe;
  bit [31:0] hist_first;
  bit counts_unknown;  // a strobe slip makes the counts of this nibble unpredictable
  bit [31:0] map_care[REC_MAP_WORDS];
  bit optional;  // its record may be lost to a reset
  bit dropped;
  int unsigned skip_count;

  // FAULTS A DIRECTED TEST REPORTS
  bit timeout_flag;  // map word 7 bit 9, seen only where the nibble still has a record
  bit parity_flag;  // map word 7 bit 8
  bit ag_parity;  // map word 14 bit 12: corrected values and the pedestal are not compared
  bit [31:0] mu_poison;  // mu integral of the group failed parity
  int gain_group = -1;  // gain working copy failed parity
  int gain_bunch;  // first bunch that reads the struck gain
  int gain_window;  // bunches either side whose marking is left open
  int header_word = -1;  // slot header word that failed parity while sending
  int integral_word = -1;  // slot integral word, 0 to 63, that failed parity while sending
  int bitmap_word = -1;  // untrusted bitmap word that failed parity while sending
  bit ends_early;  // the sender ends the record early
  bit readout_cut;  // words withheld from the mu unit on purpose
  bit short_orbit;  // a jump cut the last orbit short
  bit [31:0] jump_pos;
  bit [31:0] stray_mask_before;  // stray state before this nibble's update
  int unsigned stray_count_before[TB_GROUPS];

  int unsigned zc[];  // index bunch * TB_GROUPS + group
  int unsigned hs[];
  bit [1:0] status[];  // index bunch * TB_PORTS + port

  // AUXILIARY HISTOGRAM
  bit sec_aux;  // RECORD_SECTIONS bit 0 at the claim
  int unsigned aux_bin[];  // index bunch * TB_BINS + bin
  int unsigned aux_coinc[];  // index bunch * TB_COINC + pair
  int unsigned aux_oot[];
  bit [1:0] aux_status[];
  bit aux_care[];  // clear where the section words of a bunch are not predicted
  int unsigned aux_dbe;
  int unsigned aux_sbe;
  bit [31:0] aux_first;

  function new(int unsigned nibble, int unsigned orbit, int unsigned length, int unsigned size);
    number = nibble;
    first_orbit = orbit;
    orbit_len = length;
    nibble_size = size;
    zc = new[orbit_len * TB_GROUPS];
    hs = new[orbit_len * TB_GROUPS];
    status = new[orbit_len * TB_PORTS];
    foreach (zc[i]) begin
      zc[i] = 0;
      hs[i] = 0;
    end
    foreach (status[i]) status[i] = ECC_OK;
    aux_bin = new[orbit_len * TB_BINS];
    aux_coinc = new[orbit_len * TB_COINC];
    aux_oot = new[orbit_len];
    aux_status = new[orbit_len];
    aux_care = new[orbit_len];
    foreach (aux_bin[i]) aux_bin[i] = 0;
    foreach (aux_coinc[i]) aux_coinc[i] = 0;
    foreach (aux_oot[i]) begin
      aux_oot[i] = 0;
      aux_status[i] = ECC_OK;
      aux_care[i] = 1;
    end
    foreach (map_care[i]) map_care[i] = '1;
  endfunction

  // The first bunch that reads a struck gain is known only within a window
  function bit in_gain_window(int bunch);
    return gain_group >= 0 && bunch >= gain_bunch - gain_window && bunch < gain_bunch + gain_window;
  endfunction

  function bit map_predicted();
    foreach (map_care[i]) if (map_care[i] != '1) return 0;
    return 1;
  endfunction

  function void add(int unsigned bunch, int unsigned group, int unsigned count);
    int unsigned index = bunch * TB_GROUPS + group;
    if (count == 0) zc[index]++;
    hs[index] += count;
  endfunction

  static function int unsigned saturate(longint value, int unsigned maximum);
    return value > maximum ? maximum : int'(value);
  endfunction

  // Auxiliary values of one run crossing added to the bunch's word
  function void add_aux(int unsigned bunch, int unsigned le_count[TB_BINS], bit [TB_COINC-1:0] coinc,
                        int unsigned oot_count);
    for (int k = 0; k < TB_BINS; k++) begin
      aux_bin[bunch*TB_BINS+k] = saturate(longint'(aux_bin[bunch*TB_BINS+k]) + le_count[k], AUX_BIN_MAX);
    end
    for (int j = 0; j < TB_COINC; j++) begin
      aux_coinc[bunch*TB_COINC+j] = saturate(longint'(aux_coinc[bunch*TB_COINC+j]) + coinc[j], AUX_COINC_MAX);
    end
    aux_oot[bunch] = saturate(longint'(aux_oot[bunch]) + oot_count, AUX_BIN_MAX);
  endfunction

  // An uncorrectable codeword in a normal crossing sets every field of the word to its maximum
  function void aux_poison(int unsigned bunch);
    for (int k = 0; k < TB_BINS; k++) aux_bin[bunch*TB_BINS+k] = AUX_BIN_MAX;
    for (int j = 0; j < TB_COINC; j++) aux_coinc[bunch*TB_COINC+j] = AUX_COINC_MAX;
    aux_oot[bunch] = AUX_BIN_MAX;
  endfunction

  // Status of a word read out, from its fields once corrected
  function bit [1:0] aux_readout_status(int unsigned bunch);
    bit at_maximum = aux_oot[bunch] == AUX_BIN_MAX;
    if (aux_status[bunch] == ECC_UNCORR) return ECC_UNCORR;
    for (int k = 0; k < TB_BINS; k++) if (aux_bin[bunch*TB_BINS+k] == AUX_BIN_MAX) at_maximum = 1;
    for (int j = 0; j < TB_COINC; j++) if (aux_coinc[bunch*TB_COINC+j] == AUX_COINC_MAX) at_maximum = 1;
    if (at_maximum) return ECC_POISON;
    return aux_status[bunch];
  endfunction

  // Map fields: the events of the normal crossings and those of the readout, in bunch order
  function void aux_map(output int unsigned dbe, output int unsigned sbe, output bit [31:0] first);
    dbe = aux_dbe;
    sbe = aux_sbe;
    first = aux_first;
    if (!sec_aux) return;
    for (int b = 0; b < int'(orbit_len); b++) begin
      bit [1:0] state = aux_readout_status(b);
      if (state inside {ECC_UNCORR, ECC_POISON}) begin
        if (dbe == 0) first = {1'b1, 19'b0, 12'(b)};
        dbe++;
      end else if (state == ECC_CORR) sbe++;
    end
    if (dbe > 16'hFFFF) dbe = 16'hFFFF;
    if (sbe > 16'hFFFF) sbe = 16'hFFFF;
  endfunction

  // Four groups packed as the readout word, group 3 in the top bits
  function bit [119:0] readout_word(int unsigned bunch, int unsigned port);
    bit [119:0] word = '0;
    for (int j = 0; j < TB_GROUPS_PER_PORT; j++) begin
      int unsigned index = bunch * TB_GROUPS + port * TB_GROUPS_PER_PORT + j;
      word[30*j+:30] = {13'(zc[index]), 17'(hs[index])};
    end
    return word;
  endfunction

  // Double-bit error found by the readout of this word
  function void uncorrectable(int unsigned bunch, int unsigned port);
    status[bunch*TB_PORTS+port] = ECC_UNCORR;
    if (hist_dbe == 0) hist_first = {1'b1, 15'b0, 3'(port), 1'b0, 12'(bunch)};
    hist_dbe++;
  endfunction

endclass
