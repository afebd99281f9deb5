// Leading-edge detection, bin windows and group hit counts.
module ulm_group_reduce (
    input  logic clk,
    input  logic rst_n,
    ulm_cfg_if.unit cfg,
    ulm_pdat_if.dst in,
    ulm_grp_if.src out
);

  assign out.valid = 1'b0;
  assign out.ctx = '0;
  assign out.hits = '0;
  assign out.zero = '0;
  assign out.port_err = '0;

endmodule
