// Template class values of each bunch, from the mu unit to the afterglow unit's class RAM.
interface ulm_cls_if;
  import ulm_pkg::*;

  logic start;                 // pulse: the readout of a nibble that claimed a slot begins
  logic [NTAG_W-1:0] tag;      // with start: the nibble that writes the class values
  logic we;                    // one bunch's class values
  logic [BUNCH_W-1:0] bunch;
  ulm_cls_t data;

  modport mu(output start, output tag, output we, output bunch, output data);
  modport ag(input start, input tag, input we, input bunch, input data);
endinterface
