// Serial command decoder, fast commands, register access and read-back.
module ulm_cmd_rx (
    input  logic clk,
    input  logic rst_n,
    input  logic [ulm_pkg::CHIP_ID_W-1:0] chip_id,
    input  logic cmd_in,
    ulm_ctx_if.unit ctx,
    output logic rdbk_out,
    output logic rdbk_oe,
    ulm_fast_if.rx fast,
    ulm_reg_if.master reg_bus
);

  assign rdbk_out = 1'b0;
  assign rdbk_oe = 1'b0;
  assign fast.bcr = 1'b0;
  assign fast.ecr = 1'b0;
  assign fast.soft_reset = 1'b0;
  assign fast.nibble_start = 1'b0;
  assign reg_bus.wr = 1'b0;
  assign reg_bus.rd = 1'b0;
  assign reg_bus.addr = '0;
  assign reg_bus.wdata = '0;
  assign reg_bus.err_opcode = 1'b0;
  assign reg_bus.err_parity = 1'b0;
  assign reg_bus.err_release = 1'b0;
  assign reg_bus.err_guard = 1'b0;
  assign reg_bus.err_busy = 1'b0;

endmodule
