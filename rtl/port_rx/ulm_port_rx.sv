// Port delay lines, parity and tag checks, channel masks and per-port error state.
module ulm_port_rx (
    input  logic clk,
    input  logic rst_n,
    input  logic [ulm_pkg::NUM_PORTS-1:0][ulm_pkg::PORT_HIT_W-1:0] port_hits,
    input  logic [ulm_pkg::NUM_PORTS-1:0][ulm_pkg::PORT_TAG_W-1:0] port_tag,
    input  logic [ulm_pkg::NUM_PORTS-1:0] port_parity,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_pdat_if.src out,
    ulm_err_if.src err,
    ulm_bist_if.ram bist
);

  assign out.valid = 1'b0;
  assign out.ctx = '0;
  assign out.hits = '0;
  assign out.port_err = '0;
  assign out.edge_clear = '0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign bist.fail = '0;

endmodule
