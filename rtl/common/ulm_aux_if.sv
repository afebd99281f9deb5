// Auxiliary values of one crossing, from the group reducer to the auxiliary histogram.
interface ulm_aux_if;
  import ulm_pkg::*;

  logic valid;                                   // one transfer per crossing
  ulm_ctx_t ctx;                                 // voted copy of the crossing's context
  logic [NUM_BINS-1:0][LECNT_W-1:0] le_count;    // channels with their first leading edge at bin k
  logic [NUM_COINC-1:0] coinc;                   // both groups of the pair non-empty
  logic [LECNT_W-1:0] oot_count;                 // channels with a leading edge out of time
  // even parity: bit k over le_count[k], bit 8 over coinc, bit 9 over oot_count
  logic [AUX_CHECK_NUM-1:0] check;

  modport src(output valid, output ctx, output le_count, output coinc, output oot_count,
              output check);
  modport dst(input valid, input ctx, input le_count, input coinc, input oot_count, input check);
endinterface
