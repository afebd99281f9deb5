// Assertions that a stream of two frames with at most one flipped bit gives only its own commands.
module ulm_cmd_flip_checker
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic xing,
    input logic [1:0] frame_end,
    input logic tail_end,
    input logic flip,
    input logic [7:0] flip_pos,
    input logic [7:0] position,
    input logic [1:0][3:0] exp_fast,
    input logic [1:0] exp_wr,
    input logic [1:0] exp_rd,
    input logic [1:0][REG_ADDR_W-1:0] exp_addr,
    input logic [1:0][REG_DATA_W-1:0] exp_data,
    input logic [1:0] exp_scan,
    input logic [1:0][SCAN_STEP_W-1:0] exp_step,
    input logic [1:0] exp_taken,
    input logic [3:0] fast,  // {nibble_start, soft_reset, ecr, bcr}
    input logic wr,
    input logic rd,
    input logic [REG_ADDR_W-1:0] addr,
    input logic [REG_DATA_W-1:0] wdata,
    input logic scan_step,
    input logic step_seen,
    input logic [SCAN_STEP_W-1:0] step,
    input logic flush,
    output int failures
);

  localparam int LATENCY = 2;  // xing of the last bit to the command pulse

  // SEEN COMMAND
  logic       seen;
  logic [1:0] agrees;
  logic [1:0] used;

  assign seen = fast != '0 || wr || rd || scan_step || step_seen;

  for (genvar k = 0; k < 2; k++) begin : g_agree
    assign agrees[k] = seen && fast == exp_fast[k] && wr == exp_wr[k] && rd == exp_rd[k] &&
        (!wr || wdata == exp_data[k]) && (!(wr || rd) || addr == exp_addr[k]) &&
        scan_step == exp_scan[k] && step_seen == exp_scan[k] && (!scan_step || step == exp_step[k]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) used <= '0;
    else if (!used[0] && agrees[0]) used[0] <= 1'b1;
    else if (!used[1] && agrees[1]) used[1] <= 1'b1;
  end

  // FRAMES TAKEN AT THEIR END, FLUSH AFTER THE FLIP
  logic [1:0] end_delay;
  logic [1:0] end_due;
  logic [1:0] taken;
  logic       flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_delay <= '0;
      end_due   <= '0;
      taken     <= '0;
      flushed   <= 1'b0;
    end else begin
      end_delay <= xing ? frame_end : '0;
      end_due   <= end_delay;
      taken     <= taken | (end_due & agrees);
      if (flush && position > flip_pos) flushed <= 1'b1;
    end
  end

  initial failures = 0;

  // CLEAN STREAM
  // The disable condition reads rst_n as it is now, so an attempt that starts at the edge ending a
  // reset is not disabled. The sampled rst_n in the antecedent skips it.
  for (genvar k = 0; k < 2; k++) begin : g_clean
    a_frame_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && !flip && xing && frame_end[k] && exp_taken[k]) |-> ##LATENCY agrees[k])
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

  // A flip in the guard that follows reset can hide the first frame with no flush.
  for (genvar k = 0; k < 2; k++) begin : g_flushed
    a_lost_frame_flushed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tail_end && flip && flip_pos >= 8'(IDLE_GUARD) && exp_taken[k] && !taken[k]) |-> flushed)
    else begin
      failures++;
      $error("frame %0d lost with no flush after the flip", k);
    end
  end

endmodule
