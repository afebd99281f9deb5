class ulm_expected_record;

  int unsigned number;
  bit optional;
  bit [31:0] words[$];
  bit [31:0] care[$];  // compare mask per word
  bit ends_early;  // a sender fault cuts the record short

  function bit all_cared();
    foreach (care[i]) if (care[i] != '1) return 0;
    return 1;
  endfunction

  function int unsigned length();
    return words.size();
  endfunction

endclass
