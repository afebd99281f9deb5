// Background hand-over: one group sum per crossing, from the background counters to the formatter.
interface ulm_brdo_if;
  import ulm_pkg::*;

  logic valid;                         // pulse, one sum
  logic [NTAG_W-1:0] tag;              // nibble whose crossings the sum holds
  logic [$clog2(NUM_GROUPS)-1:0] group;
  logic [BKG_W-1:0] sum;
  logic parity;                        // even parity over sum, as kept in the bank

  modport src(output valid, output tag, output group, output sum, output parity);
  modport dst(input valid, input tag, input group, input sum, input parity);
endinterface
