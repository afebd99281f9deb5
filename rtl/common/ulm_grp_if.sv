// Group hit counts, one transfer per crossing.
interface ulm_grp_if;
  import ulm_pkg::*;

  logic valid;
  ulm_ctx_t ctx;
  logic [NUM_GROUPS-1:0][HITCNT_W-1:0] hits;  // channels with a leading edge in the window
  logic [NUM_GROUPS-1:0] zero;                // hits == 0
  logic [NUM_GROUPS-1:0] check;               // even parity over {hits, zero, check}
  logic [NUM_PORTS-1:0] port_err;

  modport src(output valid, output ctx, output hits, output zero, output check, output port_err);
  modport dst(input valid, input ctx, input hits, input zero, input check, input port_err);
endinterface
