class ulm_expected_record;

  int unsigned number;
  bit optional;
  bit [31:0] words[$];
  bit [31:0] care[$];  // compare mask per word

  function int unsigned length();
    return words.size();
  endfunction

endclass
