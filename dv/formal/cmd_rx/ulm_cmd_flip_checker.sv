// Assertions that a stream of two frames with at most one flipped bit gives only its own commands.
module ulm_cmd_flip_checker
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic xing,
    input logic [1:0] frame_end,
    input logic flip,
    input logic [1:0][3:0] exp_fast,
    input logic [1:0] exp_wr,
    input logic [1:0] exp_rd,
    input logic [1:0][REG_ADDR_W-1:0] exp_addr,
    input logic [1:0][REG_DATA_W-1:0] exp_data,
    input logic [1:0] exp_taken,
    input logic [3:0] fast,  // {nibble_start, soft_reset, ecr, bcr}
    input logic wr,
    input logic rd,
    input logic [REG_ADDR_W-1:0] addr,
    input logic [REG_DATA_W-1:0] wdata,
    output int failures
);

  localparam int LATENCY = 2;  // xing of the last bit to the command pulse

  // SEEN COMMAND
  logic       seen;
  logic [1:0] agrees;
  logic [1:0] used;

  assign seen = fast != '0 || wr || rd;

  for (genvar k = 0; k < 2; k++) begin : g_agree
    assign agrees[k] = seen && fast == exp_fast[k] && wr == exp_wr[k] && rd == exp_rd[k] &&
        (!wr || wdata == exp_data[k]) && (!(wr || rd) || addr == exp_addr[k]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) used <= '0;
    else if (!used[0] && agrees[0]) used[0] <= 1'b1;
    else if (!used[1] && agrees[1]) used[1] <= 1'b1;
  end

  initial failures = 0;

  // CLEAN STREAM
  for (genvar k = 0; k < 2; k++) begin : g_clean
    a_frame_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!flip && xing && frame_end[k] && exp_taken[k]) |-> ##LATENCY agrees[k])
    else begin
      failures++;
      $error("frame %0d not taken as sent", k);
    end

    a_frame_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!flip && xing && frame_end[k] && !exp_taken[k]) |-> ##LATENCY !seen)
    else begin
      failures++;
      $error("frame %0d gave a command although it is refused or for another chip", k);
    end
  end

  a_nothing_else :
  assert property (@(posedge clk) disable iff (!rst_n) (!flip && seen) |-> $past(
      xing && frame_end != '0, LATENCY
  ))
  else begin
    failures++;
    $error("command outside a frame end");
  end

  // ONE FLIPPED BIT
  a_only_intended :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen |-> (!used[0] && agrees[0]) || (!used[1] && agrees[1]))
  else begin
    failures++;
    $error("command that no sent frame holds, or one frame taken twice");
  end

endmodule
