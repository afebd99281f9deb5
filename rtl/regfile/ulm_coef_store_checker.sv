// Concurrent assertions on the clear after reset and the port schedule of the coefficient store.
module ulm_coef_store_checker
  import ulm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clearing,
    input logic [COEF_ADDR_W-1:0] clear_addr,
    input logic                   ram_ce,
    input logic                   ram_we,
    input logic [COEF_ADDR_W-1:0] ram_addr,
    input logic [ REG_DATA_W-1:0] ram_wdata,
    input logic                   client_grant,
    input logic                   scrub_grant,
    input logic                   read_valid,
    input logic                   read_void,
    input logic                   result_valid,
    input logic [ REG_DATA_W-1:0] result_data,
    input logic                   result_disagree
);

  localparam int CLEAR_BOUND = COEF_WORDS + 16;
  localparam int COUNT_W = $clog2(CLEAR_BOUND + 2);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  logic [COUNT_W-1:0] since_reset;

  ulm_reset_age #(.LIMIT(CLEAR_BOUND + 1)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // CLEAR
  a_clear_bound :
  assert property (clearing |-> since_reset < COUNT_W'(CLEAR_BOUND));

  a_clear_once :
  assert property (rst_n && !clearing |=> !clearing);

  a_clear_writes_zero :
  assert property (clearing |-> ram_ce && ram_we && ram_addr == clear_addr && ram_wdata == '0);

  a_clear_in_order :
  assert property (rst_n && clearing ##1 clearing |-> clear_addr == $past(clear_addr + 1'b1));

  a_clear_from_zero :
  assert property ($rose(rst_n) |-> clearing && clear_addr == '0);

  a_clear_reaches_end :
  assert property (clearing ##1 !clearing |-> $past(clear_addr) == COEF_ADDR_W'(COEF_WORDS - 1));

  // NO READ OF AN UNCLEARED WORD
  a_no_client_grant :
  assert property (clearing |-> !client_grant && !scrub_grant);

  a_void_read_zero :
  assert property (rst_n && read_valid && read_void |=>
      result_valid && result_data == '0 && !result_disagree);

endmodule
