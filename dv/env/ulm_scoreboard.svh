class ulm_scoreboard;

  ulm_expected_record expected[int unsigned];
  int unsigned received;
  int unsigned matched;
  int unsigned errors;
  int unsigned word_errors;
  longint last_number = -1;
  int unsigned claims;  // slots claimed since the last hardware reset
  int unsigned released;  // records completed since then
  int unsigned ended_early;  // records cut short by a sender fault, as expected
  longint last_full = -1;  // last record checked in full
  nibble_fate_e fate[int unsigned];

  function void add(ulm_expected_record rec);
    expected[rec.number] = rec;
  endfunction

  function int unsigned busy_slots();
    return claims > released ? claims - released : 0;
  endfunction

  // Nibbles whose records still hold a slot, oldest first
  function void slot_records(ref int unsigned numbers[$]);
    numbers.delete();
    foreach (expected[number]) if (!expected[number].optional) numbers.push_back(number);
    numbers.sort();
  endfunction

  // A soft reset frees the slot without sending its record, and the nibble's number is simply missing
  function void free_slot(int unsigned number);
    expected.delete(number);
    fate[number] = FATE_ABANDON;
    released++;
  endfunction

  function void check(word_q_t words);
    int unsigned number;
    ulm_expected_record rec;
    bit [31:0] crc;
    received++;
    if (words.size() < 3) begin
      if (!early_expected(number)) begin
        errors++;
        $error("record of %0d words is too short to name its nibble", words.size());
        return;
      end
    end else number = words[1];
    // The slot of a nibble dropped in processing or freed by a soft reset was already given back
    if (!dropped_in_processing(number) && !(fate.exists(number) && fate[number] == FATE_ABANDON)) released++;
    crc = ulm_crc32::of_words(words, words.size() - 1);
    if (crc != words[words.size()-1]) begin
      errors++;
      $error("record %0d: CRC %08h, computed over its words %08h", number, words[words.size()-1], crc);
    end
    if (last_number >= 0 && longint'(number) <= last_number) begin
      errors++;
      $error("record %0d arrived after record %0d", number, last_number);
    end
    last_number = number;
    // A record is found by its nibble number, or failing that by its first orbit
    if (!expected.exists(number) || (words.size() > 2 && expected[number].words[2] != words[2])) begin
      int unsigned other;
      bit found = 0;
      foreach (expected[key]) begin
        if (!found && words.size() > 2 && expected[key].words[2] == words[2]) begin
          other = key;
          found = 1;
        end
      end
      errors++;
      if (fate.exists(number) && fate[number] == FATE_DROP) begin
        $error("record %0d arrived, but its nibble should have been dropped", number);
      end else if (fate.exists(number) && fate[number] == FATE_ABANDON) begin
        $error("record %0d arrived, but its nibble was abandoned or its slot freed by a soft reset", number);
      end else begin
        $error("record %0d (first orbit %0d) does not match the number of an expected record", number,
               words.size() > 2 ? words[2] : 0);
      end
      if (!found) return;
      $display("comparing it with expected record %0d, which has the same first orbit", other);
      number = other;
    end
    rec = expected[number];
    expected.delete(number);
    if (rec.ends_early) begin
      check_early_end(words, rec);
      return;
    end
    account(number, rec.care[5] == '1 ? words[5] : rec.words[5]);
    if (compare(words, rec)) matched++;
  endfunction

  // SENDER FAULT
  // The record stops early with one CRC word over the words the sink accepted, so it is shorter than a
  // full one, and every word before the CRC word must match.
  function void check_early_end(word_q_t words, ulm_expected_record rec);
    int unsigned bad = 0;
    if (words.size() >= rec.length()) begin
      errors++;
      $error("record %0d should have ended early after the sender fault, but has %0d words", rec.number,
             words.size());
      return;
    end
    for (int i = 0; i + 1 < int'(words.size()); i++) begin
      if (((words[i] ^ rec.words[i]) & rec.care[i]) != 0) begin
        bad++;
        if (bad <= 8) begin
          $error("record %0d, ended early, word %0d (%s): %08h, expected %08h", rec.number, i,
                 word_name(i, rec.words[3][12:0], rec.words[0][0], rec.words[0][1]), words[i], rec.words[i]);
        end
      end
    end
    if (bad != 0) errors++;
    else ended_early++;
    $display("record %0d ended early after %0d of %0d words, as the sender fault requires", rec.number,
             words.size(), rec.length());
  endfunction

  function bit dropped_in_processing(int unsigned number);
    if (!fate.exists(number) || fate[number] != FATE_DROP) return 0;
    return !(expected.exists(number) && expected[number].ends_early);
  endfunction

  function bit early_expected(output int unsigned number);
    foreach (expected[key]) begin
      if (expected[key].ends_early) begin
        number = key;
        return 1;
      end
    end
    return 0;
  endfunction

  // NIBBLE ACCOUNTING
  // Between two full records every nibble number was dropped and counted, or abandoned.
  function void note_fate(int unsigned number, nibble_fate_e value);
    fate[number] = value;
  endfunction

  // Drops held in the skip counter or in the header of a freed record are no longer counted once a soft
  // reset clears them
  function void clear_drops(longint low, longint high);
    foreach (fate[number]) begin
      if (longint'(number) > low && longint'(number) > last_full && longint'(number) < high &&
          fate[number] == FATE_DROP) begin
        fate[number] = FATE_CLEARED;
      end
    end
  endfunction

  function void account(int unsigned number, bit [31:0] skip);
    int unsigned drops = 0;
    for (longint k = last_full + 1; k < longint'(number); k++) begin
      if (!fate.exists(int'(k))) begin
        errors++;
        $error("nibble %0d has no record before record %0d and was neither dropped nor abandoned", k, number);
      end else if (fate[int'(k)] == FATE_DROP) drops++;
    end
    if (drops != skip) begin
      errors++;
      $error("record %0d has skip count %0d, but %0d nibbles were dropped since the previous record", number,
             skip, drops);
    end
    last_full = number;
  endfunction

  function bit compare(word_q_t words, ulm_expected_record rec);
    int unsigned number = rec.number;
    if (words.size() != rec.length()) begin
      errors++;
      $error("record %0d has %0d words, expected %0d", number, words.size(), rec.length());
      return 0;
    end
    begin
      int unsigned bad = 0;
      for (int i = 0; i < int'(words.size()); i++) begin
        if (((words[i] ^ rec.words[i]) & rec.care[i]) != 0) begin
          bad++;
          if (bad <= 8) begin
            $error("record %0d word %0d (%s): %08h, expected %08h", number, i,
                   word_name(i, words[3][12:0], rec.words[0][0], rec.words[0][1]),
                   words[i], rec.words[i]);
          end
        end
      end
      if (bad != 0) begin
        errors++;
        word_errors += bad;
        $display("record %0d: %0d words differ", number, bad);
        return 0;
      end
    end
    return 1;
  endfunction

  static function string word_name(int index, int unsigned length, bit sec_aux = 0, bit sec_bkg = 0);
    int unsigned untrusted = (length + 31) / 32;
    if (index < REC_MAP_FIRST) return $sformatf("header %0d", index);
    if (index < REC_SCAN_WORD) return $sformatf("map %0d", index);
    if (index < REC_HEADER_WORDS) return "scan";
    if (index < int'(REC_HEADER_WORDS + length)) return $sformatf("bunch %0d", index - REC_HEADER_WORDS);
    index -= REC_HEADER_WORDS + length;
    if (index < int'(untrusted)) return $sformatf("untrusted %0d", index);
    index -= untrusted;
    if (index < 64) return $sformatf("%s integral %0d", index % 2 ? "hit" : "mu", index / 2);
    index -= 64;
    if (sec_aux && index < int'(REC_AUX_WORDS * length)) begin
      return $sformatf("aux bunch %0d word %0d", index / REC_AUX_WORDS, index % REC_AUX_WORDS);
    end
    if (sec_aux) index -= REC_AUX_WORDS * length;
    if (sec_bkg && index < REC_BKG_WORDS) return $sformatf("background sum %0d", index);
    if (sec_bkg) index -= REC_BKG_WORDS;
    if (index < REC_TRAILER_WORDS) return $sformatf("trailer %0d", index);
    return "CRC";
  endfunction

  // Records still owed at the end of a test
  function int unsigned missing();
    int unsigned count = 0;
    foreach (expected[number]) begin
      if (!expected[number].optional) begin
        count++;
        $error("record %0d never arrived", number);
      end
    end
    return count;
  endfunction

  function void reset_accounting();
    fate.delete();
    last_full = -1;
  endfunction

  function void forget_all();
    foreach (expected[number]) expected[number].optional = 1;
  endfunction

endclass
