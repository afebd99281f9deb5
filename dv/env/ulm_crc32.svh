class ulm_crc32;

  static function bit [31:0] update_byte(bit [31:0] crc, bit [7:0] data);
    crc = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) begin
      if (crc[0]) crc = (crc >> 1) ^ 32'hEDB88320;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  // Each word goes in as four bytes, least significant first
  static function bit [31:0] of_words(const ref word_q_t words, input int count);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int w = 0; w < count; w++) begin
      for (int b = 0; b < 4; b++) crc = update_byte(crc, words[w][8*b+:8]);
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  static function bit [31:0] of_string(string text);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < text.len(); i++) crc = update_byte(crc, text[i]);
    return crc ^ 32'hFFFF_FFFF;
  endfunction

endclass
