// Random streams of two frames with one flipped bit against the command receiver.
module tb_cmd_rx_flip;
  import ulm_pkg::*;

  localparam int POS_W = 8;
  localparam int RESET_CYCLES = 3;
  localparam int TAIL_CROSSINGS = 12;  // idle after the second frame
  localparam int GAP_MAX = 40;
  localparam int PRE_MAX = 3;
  localparam longint WATCHDOG = 20_000_000;
  localparam logic [REG_DATA_W-1:0] RDATA = 32'h3C5A_96E1;
  localparam logic [OPCODE_W-1:0] FAST_CODES[4] = '{OPC_BCR, OPC_ECR, OPC_SRESET, OPC_NSTART};
  localparam int KIND_LAST = 6;
  localparam logic [2:0] KIND_STEP = 3'd6;
  localparam int STEP_BITS = 32;

  // CLOCK, RESET AND CROSSINGS
  logic   clk;
  logic   rst_n;
  logic   xing;
  int     period;  // cycles per crossing
  int     beat;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) beat <= 1;
    else if (beat == period - 1) beat <= 0;
    else beat <= beat + 1;
  end

  assign xing = rst_n && (beat == 0);

  ulm_ctx_if sched ();

  assign sched.xing       = xing;
  assign sched.phase      = PHASE_W'(beat);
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

  // STREAM
  logic [CHIP_ID_W-1:0]                 chip_id;
  logic [          1:0][           2:0] kind_in;
  logic [          1:0][ CHIP_ID_W-1:0] chip_in;
  logic [          1:0][REG_ADDR_W-1:0] addr_in;
  logic [          1:0][REG_DATA_W-1:0] data_in;
  logic [    POS_W-1:0]                 pre_in;
  logic [    POS_W-1:0]                 gap_in;
  logic                                 flip_in;
  logic [    POS_W-1:0]                 flip_pos_in;
  logic                                 cmd_in;
  logic [    POS_W-1:0]                 position;
  logic [          1:0]                 frame_end;
  logic                                 tail_end;
  logic                                 flip;
  logic [    POS_W-1:0]                 flip_pos;
  logic [          1:0][           3:0] exp_fast;
  logic [          1:0]                 exp_wr;
  logic [          1:0]                 exp_rd;
  logic [          1:0][REG_ADDR_W-1:0] exp_addr;
  logic [          1:0][REG_DATA_W-1:0] exp_data;
  logic [          1:0]                 exp_scan;
  logic [          1:0][    STEP_W-1:0] exp_step;
  logic [          1:0]                 exp_taken;
  logic                                 rdbk_out;
  logic                                 rdbk_oe;
  int                                   failures;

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

  ulm_cmd_flip_checker u_checker (
      .clk      (clk),
      .rst_n    (rst_n),
      .xing     (xing),
      .frame_end(frame_end),
      .tail_end (tail_end),
      .flip     (flip),
      .flip_pos (flip_pos),
      .position (position),
      .exp_fast (exp_fast),
      .exp_wr   (exp_wr),
      .exp_rd   (exp_rd),
      .exp_addr (exp_addr),
      .exp_data (exp_data),
      .exp_scan (exp_scan),
      .exp_step (exp_step),
      .exp_taken(exp_taken),
      .fast     ({fast.nibble_start, fast.soft_reset, fast.ecr, fast.bcr}),
      .wr       (reg_bus.wr),
      .rd       (reg_bus.rd),
      .addr     (reg_bus.addr),
      .wdata    (reg_bus.wdata),
      .scan_step(fast.scan_step),
      .step_seen(reg_bus.step_seen),
      .step     (fast.step),
      .flush    (fast.flush),
      .failures (failures)
  );

  // COMMAND COUNT
  int commands;
  int stream_commands;
  int stream_steps;
  int stream_flushes;

  initial commands = 0;

  always @(posedge clk) begin
    if (reg_bus.wr || reg_bus.rd || fast.bcr || fast.ecr || fast.soft_reset || fast.nibble_start ||
        fast.scan_step) begin
      commands        <= commands + 1;
      stream_commands <= stream_commands + 1;
    end
    if (fast.scan_step) stream_steps <= stream_steps + 1;
    if (fast.flush) stream_flushes <= stream_flushes + 1;
    if (!rst_n) begin
      stream_commands <= 0;
      stream_steps    <= 0;
      stream_flushes  <= 0;
    end
  end

  // STREAM CHOICE
  int stream_end;

  function automatic int frame_bits(logic [2:0] kind);
    if (kind == 3'd4) return 64;
    if (kind == 3'd5 || kind == KIND_STEP) return 32;
    return 8;
  endfunction

  // Most writes carry fast-command codes in their data, at every alignment.
  function automatic logic [REG_DATA_W-1:0] write_data();
    logic [REG_DATA_W-1:0] data;
    int                    shift;

    data = $urandom;
    if ($urandom_range(3) != 0) begin
      shift = $urandom_range(REG_DATA_W - OPCODE_W);
      data  = (data & ~(32'hFF << shift)) | (32'(FAST_CODES[$urandom_range(3)]) << shift);
    end
    return data;
  endfunction

  task automatic choose_stream();
    int pre;
    int gap;
    int speed;

    chip_id = 5'($urandom);
    for (int k = 0; k < 2; k++) begin
      kind_in[k] = 3'($urandom_range(KIND_LAST));
      chip_in[k] = $urandom_range(1) == 1 ? chip_id : 5'($urandom);
      addr_in[k] = 10'($urandom);
      data_in[k] = write_data();
    end
    pre         = $urandom_range(PRE_MAX);
    gap         = $urandom_range(3) == 0 ? $urandom_range(GAP_MAX) : $urandom_range(10);
    pre_in      = POS_W'(pre);
    gap_in      = POS_W'(gap);
    stream_end  = IDLE_GUARD + pre + frame_bits(kind_in[0]) + gap + frame_bits(kind_in[1]) - 1;
    flip_in     = $urandom_range(3) != 0;
    flip_pos_in = POS_W'($urandom_range(stream_end + TAIL_CROSSINGS / 2));
    flip_pos    = flip_pos_in;
    speed       = $urandom_range(3);
    if (speed == 0) period = 2;
    else if (speed == 1) period = 3;
    else period = NUM_PHASES;
  endtask

  task automatic run_stream();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    while (int'(position) < stream_end + TAIL_CROSSINGS) @(negedge clk);
    repeat (period + 3) @(negedge clk);
  endtask

  // STREAMS
  int streams;
  int flipped;
  int flipped_all_taken;
  int sweep_errors;

  initial begin
    rst_n   = 1'b0;
    period  = 2;
    streams = 2000;
    void'($value$plusargs("streams=%d", streams));
    flipped           = 0;
    flipped_all_taken = 0;
    sweep_errors      = 0;

    for (int s = 0; s < streams; s++) begin
      @(negedge clk);
      rst_n = 1'b0;
      choose_stream();
      run_stream();

      if (flip) begin
        flipped++;
        if (stream_commands == int'(exp_taken[0]) + int'(exp_taken[1])) flipped_all_taken++;
      end
    end

    // STEP FRAME SWEEP
    // Every bit of a step frame in turn, followed by a frame of another kind, at every speed.
    for (int round = 0; round < 4; round++) begin
      for (int bit_index = 0; bit_index < STEP_BITS; bit_index++) begin
        @(negedge clk);
        rst_n = 1'b0;
        choose_stream();
        kind_in[0] = KIND_STEP;
        kind_in[1] = 3'($urandom_range(KIND_LAST - 1));
        stream_end = IDLE_GUARD + int'(pre_in) + STEP_BITS + int'(gap_in) + frame_bits(kind_in[1]);
        stream_end--;
        flip_in = 1'b1;
        flip_pos_in = POS_W'(IDLE_GUARD + int'(pre_in) + bit_index);
        flip_pos = flip_pos_in;
        run_stream();

        if (stream_steps != 0 || stream_flushes == 0) begin
          sweep_errors++;
          $error("step frame with bit %0d flipped: %0d steps, %0d flushes", bit_index,
                 stream_steps, stream_flushes);
        end
      end
    end

    $display("streams %0d, flipped %0d (all frames kept in %0d), commands %0d", streams, flipped,
             flipped_all_taken, commands);
    if (failures == 0 && sweep_errors == 0) $display("RESULT: PASS tb_cmd_rx_flip");
    else $display("RESULT: FAIL tb_cmd_rx_flip (%0d errors)", failures + sweep_errors);
    $finish;
  end

endmodule
