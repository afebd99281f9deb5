// Out-of-time counts of one crossing, from the group reducer to the background counters.
interface ulm_bkg_if;
  import ulm_pkg::*;

  logic valid;                                   // one transfer per crossing
  ulm_ctx_t ctx;                                 // voted copy of the crossing's context
  logic [NUM_GROUPS-1:0][HITCNT_W-1:0] oot;      // channels of group g with an out-of-time edge
  logic [NUM_GROUPS-1:0] check;                  // even parity over oot[g]

  modport src(output valid, output ctx, output oot, output check);
  modport dst(input valid, input ctx, input oot, input check);
endinterface
