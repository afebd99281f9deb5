// Proof harness: one flipped bit on the command line never yields another command.
module ulm_cmd_rx_formal
  import ulm_pkg::*;
#(
    parameter int POS_W = 8,
    parameter int PRE_MAX = 2,
    parameter int GAP_MAX = 9,
    parameter logic [6:0] KINDS_FIRST = '1,  // frame kinds allowed, bit per kind
    parameter logic [6:0] KINDS_SECOND = '1,
    parameter int FLIP_MIN = 0,  // crossings where the flipped bit may lie
    parameter int FLIP_MAX = 255
) (
    input logic                                 clk,
    // taken while in reset
    input logic [CHIP_ID_W-1:0]                 chip_id_in,
    input logic [          1:0][           2:0] kind_in,
    input logic [          1:0][ CHIP_ID_W-1:0] chip_in,
    input logic [          1:0][REG_ADDR_W-1:0] addr_in,
    input logic [          1:0][REG_DATA_W-1:0] data_in,
    input logic [    POS_W-1:0]                 pre_in,
    input logic [    POS_W-1:0]                 gap_in,
    input logic                                 flip_in,
    input logic [    POS_W-1:0]                 flip_pos_in
);

  localparam int KINDS = 7;
  localparam logic [REG_DATA_W-1:0] RDATA = 32'hA5C3_0F96;

  // RESET
  logic [1:0] reset_count = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end

  assign rst_n = (reset_count == 2'd3);

  // STREAM BOUNDS
  always_comb begin
    if (!rst_n) begin
      assume (kind_in[0] < 3'(KINDS) && KINDS_FIRST[kind_in[0]]);
      assume (kind_in[1] < 3'(KINDS) && KINDS_SECOND[kind_in[1]]);
      assume (!flip_in || (flip_pos_in >= POS_W'(FLIP_MIN) && flip_pos_in <= POS_W'(FLIP_MAX)));
      assume (pre_in <= POS_W'(PRE_MAX));
      assume (gap_in <= POS_W'(GAP_MAX));
    end
  end

  // CROSSINGS
  // The decoder acts only when xing is high, so a crossing is cut to two cycles here.
  logic                 xing;
  logic [CHIP_ID_W-1:0] chip_id;

  always_ff @(posedge clk) begin
    if (!rst_n) xing <= 1'b0;
    else xing <= !xing;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) chip_id <= chip_id_in;
  end

  ulm_ctx_if sched ();

  assign sched.xing       = xing;
  assign sched.phase      = xing ? '0 : PHASE_W'(1);
  assign sched.ctx        = '0;
  assign sched.soft_reset = 1'b0;

  // REGISTER FILE STAND-IN
  ulm_reg_if reg_bus ();
  ulm_fast_if fast ();

  always_ff @(posedge clk) begin
    if (!rst_n) reg_bus.rvalid <= 1'b0;
    else reg_bus.rvalid <= reg_bus.rd;
  end

  assign reg_bus.rdata = RDATA;

  // STREAM AND DESIGN
  logic                             cmd_in;
  logic [POS_W-1:0]                 position;
  logic [      1:0]                 frame_end;
  logic                             tail_end;
  logic                             flip;
  logic [      1:0][           3:0] exp_fast;
  logic [      1:0]                 exp_wr;
  logic [      1:0]                 exp_rd;
  logic [      1:0][REG_ADDR_W-1:0] exp_addr;
  logic [      1:0][REG_DATA_W-1:0] exp_data;
  logic [      1:0]                 exp_scan;
  logic [      1:0][    STEP_W-1:0] exp_step;
  logic [      1:0]                 exp_taken;
  logic                             rdbk_out;
  logic                             rdbk_oe;

  ulm_cmd_stream #(
      .POS_W(POS_W)
  ) u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .xing       (xing),
      .chip_id    (chip_id),
      .kind_in    (kind_in),
      .chip_in    (chip_in),
      .addr_in    (addr_in),
      .data_in    (data_in),
      .pre_in     (pre_in),
      .gap_in     (gap_in),
      .flip_in    (flip_in),
      .flip_pos_in(flip_pos_in),
      .cmd_in     (cmd_in),
      .position   (position),
      .frame_end  (frame_end),
      .tail_end   (tail_end),
      .flip       (flip),
      .exp_fast   (exp_fast),
      .exp_wr     (exp_wr),
      .exp_rd     (exp_rd),
      .exp_addr   (exp_addr),
      .exp_data   (exp_data),
      .exp_scan   (exp_scan),
      .exp_step   (exp_step),
      .exp_taken  (exp_taken)
  );

  ulm_cmd_rx u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .chip_id (chip_id),
      .cmd_in  (cmd_in),
      .ctx     (sched),
      .rdbk_out(rdbk_out),
      .rdbk_oe (rdbk_oe),
      .fast    (fast),
      .reg_bus (reg_bus)
  );

  // SEEN COMMAND
  logic [3:0] seen_fast;
  logic       seen;
  logic [1:0] agrees;

  assign seen_fast = {fast.nibble_start, fast.soft_reset, fast.ecr, fast.bcr};
  assign seen = seen_fast != '0 || reg_bus.wr || reg_bus.rd || fast.scan_step || reg_bus.step_seen;

  for (genvar k = 0; k < 2; k++) begin : g_match
    assign agrees[k] = seen && seen_fast == exp_fast[k] && reg_bus.wr == exp_wr[k] &&
        reg_bus.rd == exp_rd[k] && (!reg_bus.wr || reg_bus.wdata == exp_data[k]) &&
        (!(reg_bus.wr || reg_bus.rd) || reg_bus.addr == exp_addr[k]) &&
        fast.scan_step == exp_scan[k] && reg_bus.step_seen == exp_scan[k] &&
        (!fast.scan_step || fast.step == exp_step[k]);
  end

  // FRAME ENDS, TWO CYCLES ON
  logic [1:0] end_delay;
  logic [1:0] end_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_delay <= '0;
      end_due   <= '0;
    end else begin
      end_delay <= xing ? frame_end : '0;
      end_due   <= end_delay;
    end
  end

  // FRAMES USED
  logic [1:0] used;

  always_ff @(posedge clk) begin
    if (!rst_n) used <= '0;
    else if (!used[0] && agrees[0]) used[0] <= 1'b1;
    else if (!used[1] && agrees[1]) used[1] <= 1'b1;
  end

  // FRAMES TAKEN AT THEIR END, FLUSH AFTER THE FLIP
  // A flip in the guard that follows reset can hide the first frame with no flush, because nothing
  // before it was flushed. Such flips are left out of the flush property.
  logic [POS_W-1:0] flip_pos;
  logic [      1:0] taken;
  logic             flushed;
  logic             flip_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_pos <= flip_pos_in;
      taken    <= '0;
      flushed  <= 1'b0;
    end else begin
      taken <= taken | (end_due & agrees);
      if (fast.flush && position > flip_pos) flushed <= 1'b1;
    end
  end

  assign flip_ready = flip && flip_pos >= POS_W'(IDLE_GUARD);

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      if (!flip) begin
        if (end_due[0]) begin
          assert (exp_taken[0] ? agrees[0] : !seen);
        end else if (end_due[1]) begin
          assert (exp_taken[1] ? agrees[1] : !seen);
        end else begin
          assert (!seen);
        end
      end

      if (seen) assert ((!used[0] && agrees[0]) || (!used[1] && agrees[1]));

      if (tail_end && flip_ready) begin
        for (int k = 0; k < 2; k++) begin
          if (exp_taken[k] && !taken[k]) assert (flushed);
        end
      end
    end
  end

endmodule
