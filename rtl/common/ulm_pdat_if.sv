// Aligned and masked port data, one transfer per crossing.
interface ulm_pdat_if;
  import ulm_pkg::*;

  logic valid;
  ulm_ctx_t ctx;
  logic [NUM_PORTS-1:0][PORT_HIT_W-1:0] hits;  // channel-major: bit 8*ch+bin, zero for a port in error
  logic [NUM_PORTS-1:0] port_err;               // port in error for this crossing
  logic [NUM_PORTS-1:0] edge_clear;             // take bin 7 of the previous crossing as zero
  logic [NUM_PORTS-1:0] parity;                 // even parity over hits, port_err and edge_clear
  logic [NUM_PORTS-1:0] recheck_fail;           // from the reducer: this crossing's data failed

  modport src(
      output valid,
      output ctx,
      output hits,
      output port_err,
      output edge_clear,
      output parity,
      input recheck_fail
  );
  modport dst(
      input valid,
      input ctx,
      input hits,
      input port_err,
      input edge_clear,
      input parity,
      output recheck_fail
  );
endinterface
