class ulm_scoreboard;

  ulm_expected_record expected[int unsigned];
  int unsigned received;
  int unsigned matched;
  int unsigned errors;
  int unsigned word_errors;
  longint last_number = -1;
  int unsigned claims;  // slots claimed since the last hardware reset
  int unsigned released;  // records completed since then

  function void add(ulm_expected_record rec);
    expected[rec.number] = rec;
  endfunction

  function int unsigned busy_slots();
    return claims - released;
  endfunction

  function void check(word_q_t words);
    int unsigned number;
    ulm_expected_record rec;
    bit [31:0] crc;
    received++;
    released++;
    if (words.size() < REC_HEADER_WORDS + 4) begin
      errors++;
      $error("record of %0d words is too short", words.size());
      return;
    end
    crc = ulm_crc32::of_words(words, words.size() - 1);
    if (crc != words[words.size()-1]) begin
      errors++;
      $error("record %0d: CRC %08h, computed over its words %08h", words[1], words[words.size()-1], crc);
    end
    number = words[1];
    if (last_number >= 0 && longint'(number) <= last_number) begin
      errors++;
      $error("record %0d arrived after record %0d", number, last_number);
    end
    last_number = number;
    // A record is found by its nibble number, or failing that by its first orbit
    if (!expected.exists(number) || expected[number].words[2] != words[2]) begin
      int unsigned other;
      bit found = 0;
      foreach (expected[key]) begin
        if (!found && expected[key].words[2] == words[2]) begin
          other = key;
          found = 1;
        end
      end
      errors++;
      $error("record %0d (first orbit %0d) does not match the number of an expected record", number, words[2]);
      if (!found) return;
      $display("comparing it with expected record %0d, which has the same first orbit", other);
      number = other;
    end
    rec = expected[number];
    expected.delete(number);
    if (compare(words, rec)) matched++;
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
            $error("record %0d word %0d (%s): %08h, expected %08h", number, i, word_name(i, words[3][12:0]),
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

  static function string word_name(int index, int unsigned length);
    int unsigned untrusted = (length + 31) / 32;
    if (index < REC_MAP_FIRST) return $sformatf("header %0d", index);
    if (index < REC_HEADER_WORDS) return $sformatf("map %0d", index);
    if (index < int'(REC_HEADER_WORDS + length)) return $sformatf("bunch %0d", index - REC_HEADER_WORDS);
    index -= REC_HEADER_WORDS + length;
    if (index < int'(untrusted)) return $sformatf("untrusted %0d", index);
    index -= untrusted;
    if (index < 64) return $sformatf("%s integral %0d", index % 2 ? "hit" : "mu", index / 2);
    index -= 64;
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

  function void forget_all();
    foreach (expected[number]) expected[number].optional = 1;
  endfunction

endclass
