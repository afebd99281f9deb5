// Auxiliary readout: one word per restart crossing, from the auxiliary histogram to the formatter.
interface ulm_ardo_if;
  import ulm_pkg::*;

  logic valid;                 // pulse, one word
  logic [NTAG_W-1:0] tag;      // nibble whose counts the word holds, from voted state
  logic [BUNCH_W-1:0] bunch;   // from voted state: the slot address
  ulm_aux_word_t word;         // the three codewords as read, check bits included

  modport src(output valid, output tag, output bunch, output word);
  modport dst(input valid, input tag, input bunch, input word);
endinterface
