// Histogram readout of one nibble during the next nibble's restart orbit.
interface ulm_rdo_if;
  import ulm_pkg::*;

  logic start;                           // pulse before the first word
  logic [NTAG_W-1:0] tag;                // nibble whose data is read, valid with start
  logic [NUM_PORTS-1:0] port_flags;      // ports in error at any crossing of that nibble
  logic nib_bad;                         // all groups of that nibble invalid
  logic valid;                           // one word
  logic [BUNCH_W-1:0] bunch;
  logic [$clog2(NUM_PORTS)-1:0] port;
  ulm_hdata_t word;                      // corrected data
  ulm_ecc_e ecc;
  logic done;                            // pulse after the last word

  modport src(output start, output tag, output port_flags, output nib_bad, output valid,
              output bunch, output port, output word, output ecc, output done);
  modport dst(input start, input tag, input port_flags, input nib_bad, input valid,
              input bunch, input port, input word, input ecc, input done);
endinterface
