class ulm_axi_sink;

  int unsigned stall_permille;  // chance of a stalled cycle
  int unsigned long_stall_permille;  // chance per ten thousand cycles of a long stall
  int unsigned long_stall_cycles = 20000;
  bit hold;  // not ready until released
  int unsigned stall_left;

  bit [31:0] words[$];
  word_q_t records[$];
  int unsigned records_done;
  longint unsigned words_taken;
  longint unsigned ready_cycles;
  longint unsigned cycles;
  longint last_word_cycle;
  bit valid_now;  // valid in the cycle that just ended
  bit took_last;  // a CRC word was accepted in that cycle
  bit steady;  // ready in every cycle since the record's first word
  int unsigned gaps;  // cycles without a word inside a record while the sink stayed ready

  function bit next_ready();
    cycles++;
    if (hold) return 0;
    if (stall_left != 0) begin
      stall_left--;
      return 0;
    end
    if (long_stall_permille != 0 && $urandom_range(0, 9999) < long_stall_permille) begin
      stall_left = $urandom_range(long_stall_cycles / 4, long_stall_cycles);
      return 0;
    end
    if ($urandom_range(0, 999) < stall_permille) return 0;
    ready_cycles++;
    return 1;
  endfunction

  // Values seen at one clock edge
  function bit take(longint cycle, bit valid, bit ready, bit [31:0] data, bit last);
    valid_now = valid;
    took_last = valid && ready && last;
    if (words.size() != 0) begin
      if (!ready) steady = 0;
      else if (!valid && steady) gaps++;
    end
    if (!(valid && ready)) return 0;
    if (words.size() == 0) steady = 1;
    words.push_back(data);
    words_taken++;
    last_word_cycle = cycle;
    if (last) begin
      records.push_back(words);
      words.delete();
      records_done++;
      return 1;
    end
    return 0;
  endfunction

  // A record has words on the stream that the sink has not all taken
  function bit on_stream();
    return words.size() != 0 || (valid_now && !took_last);
  endfunction

  // A hardware reset cuts the record in flight
  function void cut();
    words.delete();
    valid_now = 0;
    took_last = 0;
  endfunction

endclass
