// Judges the records around one injected upset against the fault-free model and keeps the tallies.
class ulm_upset_check;

  // OUTCOMES, WORST LAST
  localparam int NONE = 0;
  localparam int FLAGGED = 1;
  localparam int SILENT = 2;
  localparam int LATER = 3;
  localparam int HANG = 4;
  localparam int OUTCOMES = 5;
  localparam bit [31:0] INT_POISON = 32'hFFFF_FFFF;

  // TALLIES BY UNIT AND BY CLASS
  string unit_names[$];
  string class_names[$];
  int unsigned by_unit[][OUTCOMES];
  int unsigned by_class[][OUTCOMES];
  int unsigned by_reader_rule;  // flagged strikes with corrected values covered by the reader rules only
  int unsigned by_reader_rule_no_raw;  // the same with no raw value differing
  string reader_rule_notes[$];
  string offenders[$];
  bit empty[];  // filling mask, set = empty bunch
  bit own_bunch_marks;  // the struck unit marks bunches one by one, see corrected_untrusted

  function new(string units[$], string classes[$]);
    unit_names = units;
    class_names = classes;
    by_unit = new[units.size()];
    by_class = new[classes.size()];
    foreach (by_unit[u, o]) by_unit[u][o] = 0;
    foreach (by_class[c, o]) by_class[c][o] = 0;
  endfunction

  static function string outcome_name(int outcome);
    case (outcome)
      NONE: return "none";
      FLAGGED: return "flagged";
      SILENT: return "silent";
      LATER: return "later";
      default: return "hang";
    endcase
  endfunction

  // RECORD LAYOUT
  static function int unsigned untrusted_first(int unsigned length);
    return REC_HEADER_WORDS + length;
  endfunction

  static function int unsigned integral_first(int unsigned length);
    return REC_HEADER_WORDS + length + (length + 31) / 32;
  endfunction

  static function int unsigned aux_first(int unsigned length);
    return integral_first(length) + 2 * TB_GROUPS;
  endfunction

  static function int unsigned bkg_first(int unsigned length, bit sec_aux);
    return aux_first(length) + (sec_aux ? REC_AUX_WORDS * length : 0);
  endfunction

  static function int unsigned trailer_first(int unsigned length, bit sec_aux, bit sec_bkg);
    return bkg_first(length, sec_aux) + (sec_bkg ? REC_BKG_WORDS : 0);
  endfunction

  // Status of a bunch's auxiliary word in the record
  static function bit [1:0] aux_status(word_q_t words, int unsigned length, int unsigned bunch);
    return words[aux_first(length)+REC_AUX_WORDS*bunch+REC_AUX_WORDS-1][31:30];
  endfunction

  static function bit crc_good(word_q_t words);
    if (words.size() < 2) return 0;
    return ulm_crc32::of_words(words, words.size() - 1) == words[words.size()-1];
  endfunction

  // A sender fault ends the record early with a good CRC, and the nibble goes into the skip count
  static function bit is_cut(word_q_t got, ulm_expected_record rec);
    return got.size() < rec.length() && crc_good(got);
  endfunction

  // READER RULES FOR CORRECTED VALUES
  // With K >= 1 the recursion runs over the whole orbit, so one untrusted raw value makes every corrected
  // value and the pedestal untrusted. With K = 0 only its own bunch is, and every bunch when it is empty.
  // The afterglow unit marks a bunch whose value took a failed series, or whose slot word failed, and
  // neither reaches another bunch through the recursion. A failed series that reaches the pedestal sets
  // ag_parity. So for a strike there only the bits that the model expects feed the rules.
  function void corrected_untrusted(word_q_t got, ulm_expected_record rec, int unsigned length,
                                    int unsigned depth, output bit suspect[], output bit all_suspect);
    int unsigned first = untrusted_first(length);
    all_suspect = 0;
    suspect = new[length];
    for (int b = 0; b < int'(length); b++) begin
      bit spreads = untrusted_bit(got, first, b) && (!own_bunch_marks || untrusted_bit(rec.words, first, b));
      suspect[b] = untrusted_bit(got, first, b);
      if (spreads && (depth > 0 || b < empty.size() && empty[b])) all_suspect = 1;
    end
  endfunction

  function void strike_in(string unit);
    own_bunch_marks = unit == "u_afterglow";
  endfunction

  // MAP FIELDS
  // Counts may only grow and flags may only appear; a first-position field may move only when
  // some count or flag grew.
  static function void map_compare(bit [31:0] got[REC_MAP_WORDS], bit [31:0] want[REC_MAP_WORDS],
                                   output bit grew, output bit lost, output bit moved);
    grew = 0;
    lost = 0;
    moved = 0;

    // word 7
    if ((want[0][31:8] & ~got[0][31:8]) != 0) lost = 1;
    if ((got[0][31:8] & ~want[0][31:8]) != 0) grew = 1;
    count_field(got[0][7:0], want[0][7:0], grew, lost);

    // words 9, 11 and 13
    for (int i = 2; i <= 6; i += 2) begin
      count_field(got[i][31:16], want[i][31:16], grew, lost);
      count_field(got[i][15:0], want[i][15:0], grew, lost);
    end

    // word 14
    if (want[7][31] && !got[7][31] || want[7][12] && !got[7][12]) lost = 1;
    if (got[7][31] && !want[7][31] || got[7][12] && !want[7][12]) grew = 1;
    if (got[7][30:24] != want[7][30:24] || got[7][15:13] != want[7][15:13]) lost = 1;
    count_field(got[7][23:16], want[7][23:16], grew, lost);

    // word 15
    count_field(got[8][31:16], want[8][31:16], grew, lost);
    count_field(got[8][15:0], want[8][15:0], grew, lost);

    // positions: words 8, 10, 12, 16 and word 14 bits 11:0
    if (got[1] != want[1] || got[3] != want[3] || got[5] != want[5] || got[7][11:0] != want[7][11:0] ||
        got[9] != want[9]) begin
      moved = 1;
    end
  endfunction

  static function void count_field(int unsigned got, int unsigned want, inout bit grew, inout bit lost);
    if (got > want) grew = 1;
    if (got < want) lost = 1;
  endfunction

  // STRUCK RECORD
  // Returns NONE, FLAGGED or SILENT. `extra_skip` is the number of nibbles that the block dropped and the
  // model did not since the previous record. `why` names the first unflagged difference, or the flags.
  // `rule_only` tells that some corrected value or the pedestal was covered by the reader rules alone, and
  // `raw_moved` that some raw value differs.
  function int judge_struck(word_q_t got, ulm_expected_record rec, int unsigned extra_skip, output string why,
                            output bit rule_only, output bit raw_moved);
    int unsigned length = rec.words[3][12:0];
    int unsigned first_untrusted = untrusted_first(length);
    int unsigned first_integral = integral_first(length);
    int unsigned first_aux = aux_first(length);
    int unsigned first_bkg = bkg_first(length, rec.words[0][0]);
    int unsigned trailer = trailer_first(length, rec.words[0][0], rec.words[0][1]);
    bit aux_flagged = 0;
    bit bkg_parity;
    bit [7:0] new_ports;
    bit port_flagged = 0;
    bit [31:0] got_map[REC_MAP_WORDS];
    bit [31:0] want_map[REC_MAP_WORDS];
    bit header_parity, integral_parity, slot_dbe, ag_parity, all_invalid, map_parity, all_suspect;
    bit suspect[];
    bit mask_shrunk, excluded_grew, new_untrusted, map_grew, map_lost, map_moved;
    bit invalid_group, integral_poison;
    int unsigned silent_words;
    string flags;

    rule_only = 0;
    raw_moved = 0;
    if (got.size() != rec.length()) begin
      if (!crc_good(got)) begin
        why = $sformatf("%0d of %0d words with a bad CRC", got.size(), rec.length());
        return FLAGGED;
      end
      if (got.size() < rec.length()) begin
        why = $sformatf("cut after %0d of %0d words", got.size(), rec.length());
        return FLAGGED;
      end
      why = $sformatf("%0d words, %0d expected, with a good CRC", got.size(), rec.length());
      return SILENT;
    end
    if (!crc_good(got)) begin
      why = "bad CRC";
      return FLAGGED;
    end
    if (differences(got, rec, extra_skip) == 0) begin
      why = "";
      return NONE;
    end

    // Flags the record carries
    header_parity = got[trailer+1][30];
    integral_parity = got[trailer+1][29];
    bkg_parity = got[trailer+1][28];
    new_ports = got[7][31:24] & ~rec.words[7][31:24];
    slot_dbe = got[13][31:16] != 0;
    ag_parity = got[14][12];
    all_invalid = got[7][10];
    map_parity = got[7][8] && !rec.words[7][8];
    corrected_untrusted(got, rec, length, rec.words[3][31:24], suspect, all_suspect);
    mask_shrunk = (got[4] & ~rec.words[4]) == 0 && got[4] != rec.words[4];
    excluded_grew = got[11][15:0] > rec.words[11][15:0];
    for (int i = 0; i < REC_MAP_WORDS; i++) begin
      got_map[i] = got[REC_MAP_FIRST+i];
      want_map[i] = rec.words[REC_MAP_FIRST+i];
    end
    // Groups that left the mask raise no EV_SATURATED, so that count may fall with them
    if ((mask_shrunk || all_invalid) && got_map[4][31:16] < want_map[4][31:16]) want_map[4][31:16] = got_map[4][31:16];
    // A poisoned histogram word is excluded where it would have saturated, so EV_SATURATED may fall by
    // as many as EV_EXCLUDED grew when the map shows a new EV_HIST_DBE
    if (got_map[2][31:16] > want_map[2][31:16] && got_map[4][31:16] < want_map[4][31:16] &&
        got_map[4][15:0] > want_map[4][15:0] &&
        want_map[4][31:16] - got_map[4][31:16] <= got_map[4][15:0] - want_map[4][15:0]) begin
      want_map[4][31:16] = got_map[4][31:16];
    end
    map_compare(got_map, want_map, map_grew, map_lost, map_moved);
    new_untrusted = 0;
    for (int w = int'(first_untrusted); w < int'(first_integral); w++) begin
      if ((got[w] & ~rec.words[w]) != 0) new_untrusted = 1;
    end
    for (int b = 0; b < int'(length); b++) begin
      bit [31:0] diff = (got[REC_HEADER_WORDS+b] ^ rec.words[REC_HEADER_WORDS+b]) & rec.care[REC_HEADER_WORDS+b];
      if (diff[15:0] != 0) raw_moved = 1;
    end

    silent_words = 0;
    invalid_group = 0;
    integral_poison = 0;
    why = "";
    for (int i = 0; i < int'(rec.length()) - 1; i++) begin
      bit [31:0] diff = (got[i] ^ rec.words[i]) & rec.care[i];
      bit covered = 1;
      if (i == 5) diff = (got[i] ^ (rec.words[i] + extra_skip)) & rec.care[i];
      if (diff == 0) continue;
      if (i == 1 || i == 2) covered = header_parity || map_parity;
      else if (i < 4) covered = header_parity;
      else if (i == 4) covered = header_parity || mask_shrunk;
      else if (i == 5) covered = header_parity;
      else if (i == 6) begin
        covered = header_parity || slot_dbe || ag_parity || mask_shrunk || all_invalid;
        if (!covered && all_suspect) begin
          covered = 1;
          rule_only = 1;
        end
      end else if (i < REC_SCAN_WORD) begin
        covered = header_parity || map_parity || !map_lost && (map_grew || !map_moved);
      end else if (i == REC_SCAN_WORD) begin
        // The scan word is a word of the map
        covered = header_parity || map_parity;
      end else if (i < REC_HEADER_WORDS) begin
        covered = header_parity;
      end else if (i < int'(first_untrusted)) begin
        int unsigned b = i - REC_HEADER_WORDS;
        bit marked = untrusted_bit(got, first_untrusted, b);
        // A bit that the afterglow unit added covers a raw value only when a slot word failed
        bit raw_marked = marked && (!own_bunch_marks || untrusted_bit(rec.words, first_untrusted, b) || slot_dbe);
        bit trusted_raw = !raw_marked && !mask_shrunk && !all_invalid;
        bit flagged_corrected = marked || mask_shrunk || all_invalid || slot_dbe || ag_parity || header_parity;
        if (diff[15:0] != 0 && trusted_raw) covered = 0;
        if (diff[31:16] != 0 && !flagged_corrected) begin
          if (suspect[b] || all_suspect) rule_only = 1;
          else covered = 0;
        end
      end else if (i < int'(first_integral)) begin
        // An untrusted bit may appear; one may vanish only when its groups left the mask
        covered = (rec.words[i] & ~got[i]) == 0 || mask_shrunk || all_invalid;
      end else if (i < int'(first_aux)) begin
        int unsigned group = (i - first_integral) / 2;
        covered = got[i] == INT_POISON || integral_parity || !got[4][group] || excluded_grew || all_invalid;
        if (got[i] == INT_POISON) integral_poison = 1;
        else if (!got[4][group]) invalid_group = 1;
      end else if (i < int'(first_aux + REC_AUX_WORDS * length) && rec.words[0][0]) begin
        // A status other than ECC_OK flags every word of that bunch's section. A port that the
        // map newly names lost the hits of its crossings in error, which the bins sum over all ports.
        covered = aux_status(got, length, (i - first_aux) / REC_AUX_WORDS) != ECC_OK;
        if (covered) aux_flagged = 1;
        else if (new_ports != 0) begin
          covered = 1;
          port_flagged = 1;
        end
      end else if (i >= int'(first_bkg) && i < int'(trailer)) begin
        // A sum that failed parity is sent as BKG_POISON, flagged in the map or in trailer 1. The
        // sum of a group whose port the map newly names lost that port's crossings in error.
        covered = got[i] == BKG_POISON && (map_parity || bkg_parity);
        if (!covered && new_ports[(i - first_bkg) / TB_GROUPS_PER_PORT]) begin
          covered = 1;
          port_flagged = 1;
        end
      end else if (i == int'(trailer)) begin
        covered = got[i][31:16] >= rec.words[i][31:16] && got[i][15:0] >= rec.words[i][15:0];
      end else begin
        covered = (rec.words[i][31:28] & ~got[i][31:28]) == 0 && diff[27:12] == 0 && (got[i][31] || diff[11:0] == 0);
      end
      if (!covered) begin
        $display("judge: unflagged word %0d (%s) %08h, expected %08h, map grew %0d lost %0d moved %0d", i,
                 ulm_scoreboard::word_name(i, length, rec.words[0][0], rec.words[0][1]), got[i], rec.words[i],
                 map_grew, map_lost, map_moved);
        silent_words++;
        if (why == "") begin
          why = $sformatf("word %0d (%s) %08h, expected %08h", i,
                          ulm_scoreboard::word_name(i, length, rec.words[0][0], rec.words[0][1]), got[i], rec.words[i]);
        end
      end
    end
    if (silent_words != 0) begin
      why = $sformatf("%s, %0d unflagged words", why, silent_words);
      return SILENT;
    end

    flags = "";
    if (header_parity) flags = {flags, " header_parity"};
    if (map_parity) flags = {flags, " map_parity"};
    if (integral_parity) flags = {flags, " integral_parity"};
    if (slot_dbe) flags = {flags, " slot_dbe"};
    if (ag_parity) flags = {flags, " ag_parity"};
    if (all_invalid) flags = {flags, " all_invalid"};
    if (mask_shrunk) flags = {flags, " mask"};
    if (new_untrusted) flags = {flags, " untrusted"};
    if (rule_only) flags = {flags, " reader_rule"};
    if (map_grew) flags = {flags, " map"};
    if (excluded_grew) flags = {flags, " excluded"};
    if (integral_poison) flags = {flags, " int_poison"};
    if (invalid_group) flags = {flags, " integral_of_invalid_group"};
    if (aux_flagged) flags = {flags, " aux_status"};
    if (bkg_parity) flags = {flags, " bkg_parity"};
    if (port_flagged) flags = {flags, " port_flags"};
    why = flags.len() > 0 ? flags.substr(1, flags.len() - 1) : "flags";
    return FLAGGED;
  endfunction

  static function bit untrusted_bit(word_q_t words, int unsigned first_untrusted, int unsigned bunch);
    return words[first_untrusted+bunch/32][bunch%32];
  endfunction

  // Words that differ where the model cares, the CRC word left out and the skip count allowed to grow
  static function int unsigned differences(word_q_t got, ulm_expected_record rec, int unsigned extra_skip);
    int unsigned count = 0;
    for (int i = 0; i < int'(rec.length()) - 1 && i < int'(got.size()); i++) begin
      bit [31:0] want = i == 5 ? rec.words[i] + extra_skip : rec.words[i];
      if (((got[i] ^ want) & rec.care[i]) != 0) count++;
    end
    return count;
  endfunction

  // STRAY STATE CARRIED OVER
  // The struck nibble's stray update, read back from its record's flags: ports out of the clean set,
  // poisoned groups, all invalid or skipped. The first case is the likeliest; the others are what the
  // same flags also allow, tried in order when a later record differs.
  typedef struct {
    bit [TB_PORTS-1:0] ports;
    bit [31:0] poisoned;
    bit all_invalid;
    bit skip;
  } stray_case_t;

  static function void stray_cases(word_q_t got, ulm_expected_record rec, bit [31:0] enabled,
                                   bit [31:0] mask_before, output stray_case_t cases[$]);
    int unsigned length = rec.words[3][12:0];
    int unsigned first_integral = integral_first(length);
    int unsigned trailer = trailer_first(length, rec.words[0][0], rec.words[0][1]);
    stray_case_t found;
    bit port_named = 0;
    bit excluded_grew;
    bit parity_grew;

    cases.delete();
    if (got.size() != rec.length() || !crc_good(got)) return;
    // A slot header or map word that failed after the update tells nothing about it
    if (got[trailer+1][30]) return;

    found.ports = got[7][31:24] | got[7][23:16];
    found.poisoned = '0;
    found.all_invalid = got[7][10];
    found.skip = 0;

    // A flagged port leaves all its nibble-valid groups out of the valid-group mask
    if (!found.all_invalid) begin
      for (int p = 0; p < TB_PORTS; p++) begin
        bit [3:0] live = enabled[4*p+:4] & ~mask_before[4*p+:4];
        if (live != 0 && (got[4][4*p+:4] & live) == 0) found.ports[p] = 1;
      end
    end

    // Ports of the first histogram error and of the first excluded word
    if (got[10][31]) found.ports[got[10][15:13]] = 1;
    if (got[12][31]) begin
      found.ports[got[12][15:13]] = 1;
      if (got[12] != rec.words[12]) port_named = 1;
    end
    if (got[10][31] && got[10] != rec.words[10]) port_named = 1;
    excluded_grew = got[11][15:0] > rec.words[11][15:0];

    // Integrals poisoned by the mu unit; with integral_parity set a slot integral failed instead
    if (!got[trailer+1][29]) begin
      for (int g = 0; g < TB_GROUPS; g++) begin
        if (got[first_integral+2*g] == INT_POISON || got[first_integral+2*g+1] == INT_POISON) found.poisoned[g] = 1;
      end
    end
    parity_grew = got[7][8] && !rec.words[7][8];

    cases.push_back(found);
    // An excluded word whose port the record does not name
    if (excluded_grew && !port_named) begin
      for (int p = 0; p < TB_PORTS; p++) begin
        stray_case_t other = found;
        if (found.ports[p]) continue;
        other.ports[p] = 1;
        cases.push_back(other);
      end
    end
    // A parity failure after the clean set was fixed skips the update
    // A failing map word is sent as stored, so its flags may be wrong and the update may be as modelled
    if (parity_grew) begin
      stray_case_t other = found;
      other.skip = 1;
      cases.push_back(other);
      other = '{ports: '0, poisoned: '0, all_invalid: 0, skip: 0};
      cases.push_back(other);
    end
  endfunction

  // A dropped struck nibble leaves no flags to read its stray update from. The update is taken as
  // modelled first, then as skipped, with all groups invalid, with one more port out of the clean set, or
  // with one more group poisoned.
  static function void dropped_stray_cases(output stray_case_t cases[$]);
    stray_case_t none = '{ports: '0, poisoned: '0, all_invalid: 0, skip: 0};
    stray_case_t other;
    cases.delete();
    cases.push_back(none);
    other = none;
    other.skip = 1;
    cases.push_back(other);
    other = none;
    other.all_invalid = 1;
    cases.push_back(other);
    for (int p = 0; p < TB_PORTS; p++) begin
      other = none;
      other.ports[p] = 1;
      cases.push_back(other);
    end
    for (int g = 0; g < TB_GROUPS; g++) begin
      other = none;
      other.poisoned[g] = 1;
      cases.push_back(other);
    end
  endfunction

  // RECORD AFTER THE STRUCK ONES
  // A nibble marked by a jump or strobe mismatch may run one orbit long, which moves the first orbit
  // of every later nibble by one.
  function bit judge_later(word_q_t got, ulm_expected_record rec, int unsigned extra_skip, bit orbit_shift,
                           output string why);
    int unsigned length = rec.words[3][12:0];
    if (got.size() != rec.length()) begin
      why = $sformatf("%0d words, expected %0d", got.size(), rec.length());
      return 0;
    end
    if (!crc_good(got)) begin
      why = "bad CRC";
      return 0;
    end
    for (int i = 0; i < int'(rec.length()) - 1; i++) begin
      bit [31:0] want = i == 5 ? rec.words[i] + extra_skip : rec.words[i];
      if (i == 2 && orbit_shift && got[i] == want + 1) continue;
      if (((got[i] ^ want) & rec.care[i]) != 0) begin
        why = $sformatf("word %0d (%s) %08h, expected %08h, %0d words differ", i,
                        ulm_scoreboard::word_name(i, length, rec.words[0][0], rec.words[0][1]), got[i], want,
                        differences(got, rec, extra_skip));
        return 0;
      end
    end
    why = "";
    return 1;
  endfunction

  // TALLIES
  function void tally(int unsigned unit, int unsigned kind, int outcome, bit rule_only, bit raw_moved,
                     string reg_name);
    by_unit[unit][outcome]++;
    by_class[kind][outcome]++;
    if (outcome == FLAGGED && rule_only) begin
      by_reader_rule++;
      if (!raw_moved) begin
        by_reader_rule_no_raw++;
        reader_rule_notes.push_back(reg_name);
      end
    end
    if (outcome >= SILENT) offenders.push_back($sformatf("%s %s", outcome_name(outcome), reg_name));
  endfunction

  function int unsigned total(int outcome);
    int unsigned sum = 0;
    foreach (by_unit[u]) sum += by_unit[u][outcome];
    return sum;
  endfunction

  function void report();
    int unsigned sums[OUTCOMES];
    $display("UPSET_TABLE %-16s %8s %10s %8s %8s %8s %6s", "unit", "strikes", "no_effect", "flagged", "silent",
             "later", "hang");
    foreach (sums[o]) sums[o] = 0;
    foreach (by_unit[u]) begin
      int unsigned strikes = 0;
      for (int o = 0; o < OUTCOMES; o++) begin
        strikes += by_unit[u][o];
        sums[o] += by_unit[u][o];
      end
      $display("UPSET_TABLE %-16s %8d %10d %8d %8d %8d %6d", unit_names[u], strikes, by_unit[u][NONE],
               by_unit[u][FLAGGED], by_unit[u][SILENT], by_unit[u][LATER], by_unit[u][HANG]);
    end
    $display("UPSET_TABLE %-16s %8d %10d %8d %8d %8d %6d", "all", sums[0] + sums[1] + sums[2] + sums[3] + sums[4],
             sums[NONE], sums[FLAGGED], sums[SILENT], sums[LATER], sums[HANG]);
    foreach (by_class[c]) begin
      int unsigned strikes = 0;
      for (int o = 0; o < OUTCOMES; o++) strikes += by_class[c][o];
      $display("UPSET_TABLE %-16s %8d %10d %8d %8d %8d %6d", {"class ", class_names[c]}, strikes, by_class[c][NONE],
               by_class[c][FLAGGED], by_class[c][SILENT], by_class[c][LATER], by_class[c][HANG]);
    end
    $display("flagged strikes with corrected values covered by the reader rules alone: %0d, %0d of them with no raw value differing",
             by_reader_rule, by_reader_rule_no_raw);
    foreach (reader_rule_notes[i]) $display("UPSET_READER_RULE_NO_RAW %s", reader_rule_notes[i]);
    foreach (offenders[i]) $display("UPSET_OFFENDER %s", offenders[i]);
  endfunction

endclass
