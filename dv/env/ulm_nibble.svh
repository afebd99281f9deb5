// Error map words 7 to 16 of a record with their compare masks, and the map's step-uncertain bit
class ulm_error_map;

  bit [31:0] words[REC_MAP_WORDS];
  bit [31:0] care[REC_MAP_WORDS];
  bit uncertain;
  bit uncertain_care = 1;
  bit in_flight[REC_MAP_WORDS];  // events of a readout may still be on their way to the map

  function new();
    foreach (words[i]) begin
      words[i] = '0;
      care[i] = '1;
      in_flight[i] = 0;
    end
  endfunction

  function ulm_error_map copy();
    ulm_error_map other = new();
    other.words = words;
    other.care = care;
    other.uncertain = uncertain;
    other.uncertain_care = uncertain_care;
    other.in_flight = in_flight;
    return other;
  endfunction

  static function bit [31:0] add_field(bit [31:0] a, bit [31:0] b, int low, int width);
    longint sum = longint'((a >> low) & ((64'd1 << width) - 1)) + ((b >> low) & ((64'd1 << width) - 1));
    longint maximum = (longint'(1) << width) - 1;
    bit [31:0] mask = 32'(((64'd1 << width) - 1) << low);
    if (sum > maximum) sum = maximum;
    return (a & ~mask) | (32'(sum << low) & mask);
  endfunction

  // Compare mask of a count field: known only when both parts are known
  static function bit [31:0] care_field(bit [31:0] a, bit [31:0] b, int low, int width);
    bit [31:0] mask = 32'(((64'd1 << width) - 1) << low);
    bit known = (a & mask) == mask && (b & mask) == mask;
    return known ? mask : '0;
  endfunction

  // The first of two first fields, lowest bunch and then lowest port; a field without its valid bit loses
  static function bit [31:0] first_of(bit [31:0] a, bit [31:0] b);
    if (!a[31]) return b;
    if (!b[31]) return a;
    return {a[11:0], a[15:13]} <= {b[11:0], b[15:13]} ? a : b;
  endfunction

  // Events of another map gathered into this one: flags are ORed, counts added with saturation and
  // first fields keep the lowest bunch, then the lowest port
  function void add(ulm_error_map other);
    bit [31:0] a[REC_MAP_WORDS] = words;
    bit [31:0] ca[REC_MAP_WORDS] = care;
    bit [31:0] b[REC_MAP_WORDS] = other.words;
    bit [31:0] cb[REC_MAP_WORDS] = other.care;

    // word 7
    words[0] = ((a[0] | b[0]) & 32'hFFFF_FF00) | (add_field(a[0], b[0], 0, 8) & 32'h0000_00FF);
    care[0] = (ca[0] & cb[0] & 32'hFFFF_FF00) | care_field(ca[0], cb[0], 0, 8);

    // jump position: the specification orders two first jumps of merged nibbles nowhere
    if (a[1] == 0) words[1] = b[1];
    care[1] = ca[1] & cb[1];
    if (a[1] != 0 && b[1] != 0) care[1] = '0;

    // counts
    foreach (words[i]) begin
      if (i == 2 || i == 4 || i == 6 || i == 8) begin
        words[i] = add_field(add_field(a[i], b[i], 0, 16), b[i], 16, 16);
        care[i] = care_field(ca[i], cb[i], 0, 16) | care_field(ca[i], cb[i], 16, 16);
      end
    end

    // first fields
    words[3] = first_of(a[3], b[3]);
    words[5] = first_of(a[5], b[5]);
    words[9] = first_of(a[9], b[9]);
    foreach (words[i]) if (i == 3 || i == 5 || i == 9) care[i] = (ca[i] == '1 && cb[i] == '1) ? '1 : '0;

    // word 14: first slot error, coefficient events and the afterglow parity flag
    words[7] = first_of({a[7][31], 19'b0, a[7][11:0]}, {b[7][31], 19'b0, b[7][11:0]});
    words[7][23:16] = 8'(add_field(a[7], b[7], 16, 8) >> 16);
    words[7][12] = a[7][12] | b[7][12];
    words[7][30:24] = a[7][30:24] | b[7][30:24];
    words[7][15:13] = a[7][15:13] | b[7][15:13];
    care[7] = ca[7] & cb[7];
    if (!(ca[7][31] && cb[7][31] && ca[7][11:0] == '1 && cb[7][11:0] == '1)) begin
      care[7][31] = 0;
      care[7][11:0] = '0;
    end
    care[7][23:16] = care_field(ca[7], cb[7], 16, 8) >> 16;

    // scan word bit 30
    uncertain_care = uncertain_care && other.uncertain_care || uncertain && uncertain_care ||
                     other.uncertain && other.uncertain_care;
    uncertain = uncertain | other.uncertain;
    foreach (in_flight[i]) in_flight[i] = in_flight[i] | other.in_flight[i];
  endfunction

endclass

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
  bit uncertain_event;  // EV_STEP_UNCERTAIN raised with this nibble's tag
  int unsigned hist_dbe;
  int unsigned hist_sbe;  // corrected in a normal crossing
  int unsigned readout_sbe;  // corrected at the readout
  bit [31:0] hist_first;
  bit counts_unknown;  // a strobe slip makes the counts of this nibble unpredictable
  bit [31:0] map_care[REC_MAP_WORDS];
  bit optional;  // its record may be lost to a reset
  bit dropped;
  int unsigned skip_count;

  // MERGED MAPS
  // A nibble that reopened a held tag takes over the held map at its release, with every event
  // gathered there. `own` is the map of this nibble's events alone, formed when its readout starts.
  ulm_error_map inherited;
  ulm_error_map own;
  longint finish_cycle = -1;
  longint pending_until[REC_MAP_WORDS];  // a map word may still change in the block until this cycle
  bit discard_restart;  // opened by a discard restart, not by a readout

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
  bit [3:0] series_bad;  // a check failed in the afterglow series before its last pass
  int unsigned class_sbe;  // class RAM words corrected in the last pass
  int class_dbe_bunch = -1;  // class RAM word uncorrectable in the last pass
  int slot_dbe_bunch = -1;  // slot word uncorrectable at the read for the write-back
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

  // BACKGROUND COUNTERS
  bit sec_bkg;  // RECORD_SECTIONS bit 1 at the claim
  longint unsigned bkg_sum[TB_GROUPS];  // out-of-time channels of the group over the nibble's run crossings
  bit [31:0] bkg_poison;  // sum failed parity in the counters, sent as BKG_POISON
  bit [31:0] bkg_slot_poison;  // sum failed parity in its record slot, sent as BKG_POISON with bkg_parity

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
    foreach (map_care[i]) begin
      map_care[i] = '1;
      pending_until[i] = -1;
    end
    foreach (bkg_sum[g]) bkg_sum[g] = 0;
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

  function void add_bkg(int unsigned oot[TB_GROUPS]);
    foreach (bkg_sum[g]) bkg_sum[g] += oot[g];
  endfunction

  // Background sum of a group as its record sends it
  function bit [31:0] bkg_word(int unsigned group);
    if (bkg_poison[group] || bkg_slot_poison[group]) return BKG_POISON;
    return 32'(bkg_sum[group]);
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

  // Single-bit error corrected by the readout of this word
  function void corrected_at_readout(int unsigned bunch, int unsigned port);
    status[bunch*TB_PORTS+port] = ECC_CORR;
    readout_sbe++;
  endfunction

  // Double-bit error found by the readout of this word
  function void uncorrectable(int unsigned bunch, int unsigned port);
    status[bunch*TB_PORTS+port] = ECC_UNCORR;
    if (hist_dbe == 0) hist_first = {1'b1, 15'b0, 3'(port), 1'b0, 12'(bunch)};
    hist_dbe++;
  endfunction

endclass

// A held map reopened by a boundary: the held nibble, the nibbles that reopened it, and the sum of
// their events taken at every crossing in which it changed
class ulm_map_merge;

  ulm_nibble held;
  ulm_nibble reopeners[$];
  longint cycles[$];
  ulm_error_map sums[$];
  longint handover = -1;  // cycle of the hand-over, once the held record started

  // The sum as it stood at the end of `cycle`, or an empty map before the first one
  function ulm_error_map sum_at(longint cycle);
    ulm_error_map found = new();
    foreach (cycles[i]) if (cycles[i] <= cycle) found = sums[i];
    return found;
  endfunction

  function bit same(ulm_error_map a, ulm_error_map b);
    foreach (a.words[i]) begin
      if (a.words[i] != b.words[i] || a.care[i] != b.care[i] || a.in_flight[i] != b.in_flight[i]) return 0;
    end
    return a.uncertain == b.uncertain && a.uncertain_care == b.uncertain_care;
  endfunction

  function void note(longint cycle, ulm_error_map sum);
    if (sums.size() != 0 && same(sums[$], sum)) return;
    cycles.push_back(cycle);
    sums.push_back(sum);
  endfunction

endclass
