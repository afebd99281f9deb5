// One copy of the fast-command decoder with its own output register.
(* keep_hierarchy = "yes" *)
module ulm_cmd_fast_dec
  import ulm_pkg::*;
#(
    parameter int FAST_W = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                opcode_end,  // eighth bit of a frame in this cycle
    input  logic [OPCODE_W-1:0] window,
    output logic [  FAST_W-1:0] fast         // {nibble_start, soft_reset, ecr, bcr}
);

  logic [FAST_W-1:0] decoded;

  always_comb begin
    decoded    = '0;
    decoded[0] = opcode_end && (window == OPC_BCR);
    decoded[1] = opcode_end && (window == OPC_ECR);
    decoded[2] = opcode_end && (window == OPC_SRESET);
    decoded[3] = opcode_end && (window == OPC_NSTART);
  end

  ulm_tmr_copy #(
      .WIDTH(FAST_W)
  ) u_copy (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (decoded),
      .q    (fast)
  );

endmodule
