// Serial command decoder, fast commands, register access and read-back.
module ulm_cmd_rx (
    input logic clk,
    input logic rst_n,
    input logic [ulm_pkg::CHIP_ID_W-1:0] chip_id,
    input logic cmd_in,
    ulm_ctx_if.unit ctx,
    output logic rdbk_out,
    output logic rdbk_oe,
    ulm_fast_if.rx fast,
    ulm_reg_if.master reg_bus
);
  import ulm_pkg::*;

  localparam int COUNT_W = 7;
  localparam int WRITE_GROUPS = 7;
  localparam int READ_GROUPS = 3;
  localparam int WRITE_BITS = OPCODE_W + WRITE_GROUPS * (GROUP_PAYLOAD_W + 1);  // 64
  localparam int READ_BITS = OPCODE_W + READ_GROUPS * (GROUP_PAYLOAD_W + 1);  // 32
  localparam int PAYLOAD_W = WRITE_GROUPS * GROUP_PAYLOAD_W;  // 49
  localparam int READ_PAYLOAD_W = READ_GROUPS * GROUP_PAYLOAD_W;  // 21
  localparam int READ_PADS = 5;
  localparam int STEP_PADS = 4;
  localparam int WRITE_PADS = 1;
  localparam int READ_TOP = READ_PAYLOAD_W - 1;
  localparam int GROUP_POS_W = $clog2(GROUP_PAYLOAD_W + 1);
  localparam int SURV_W = 8;
  localparam int LINE_W = 6;
  localparam int RDBK_LEFT_W = 6;
  localparam int NUM_FAST = 4;
  localparam int FAST_BCR = 0;
  localparam int FAST_ECR = 1;
  localparam int FAST_SRESET = 2;
  localparam int FAST_NSTART = 3;
  localparam logic [2:0] PREAMBLE = 3'b101;
  localparam logic [LINE_W-1:0] LAST_FREE_START = LINE_W'(RDBK_BUSY - RDBK_GAP);  // 35

  typedef enum logic [2:0] {
    MODE_IDLE   = 3'd0,
    MODE_OPCODE = 3'd1,
    MODE_WRITE  = 3'd2,
    MODE_READ   = 3'd3,
    MODE_GUARD  = 3'd4,
    MODE_STEP   = 3'd5
  } mode_e;

  typedef struct packed {
    mode_e mode;
    logic [COUNT_W-1:0] count;  // frame bits received, or idle crossings in the guard
  } frame_t;

  localparam int FRAME_W = $bits(frame_t);

  // INPUT SAMPLE
  logic                 bit_valid;
  logic                 cmd_bit;
  logic [ OPCODE_W-2:0] history;
  logic [ OPCODE_W-1:0] window;
  logic [PAYLOAD_W-2:0] payload;
  logic [PAYLOAD_W-1:0] payload_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_bit <= 1'b0;
      history <= '0;
    end else begin
      if (ctx.xing) cmd_bit <= cmd_in;
      if (bit_valid) history <= window[OPCODE_W-2:0];
    end
  end

  assign window      = {history[OPCODE_W-2:0], cmd_bit};
  assign payload_now = {payload, cmd_bit};

  // The sample strobe is triplicated with the line control at the end, because a repeated sample
  // could shift a frame past its checks. A flip in the sample or the history acts as a flipped line
  // bit, which the code table and parity catch.
  logic bit_valid_d;

  // TRIPLICATED FRAME STATE
  frame_t frame_q;
  frame_t frame_d;
  logic [FRAME_W-1:0] frame_copy[3];

  for (genvar i = 0; i < 3; i++) begin : g_frame
    ulm_tmr_copy #(
        .WIDTH(FRAME_W),
        .RESET({MODE_GUARD, COUNT_W'(0)})
    ) u_copy (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (frame_d),
        .q    (frame_copy[i])
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Copy disagreement is outvoted and rewritten here, nothing else is done with it.
  ulm_vote3 #(
      .WIDTH(FRAME_W)
  ) u_frame_vote (
      .a       (frame_copy[0]),
      .b       (frame_copy[1]),
      .c       (frame_copy[2]),
      .y       (frame_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FRAME DECODE
  logic              opcode_end;
  logic              known_opcode;
  logic              marker_slot;
  logic              frame_last;
  logic              write_good;
  logic              read_good;
  logic              step_good;
  logic              step_last;
  logic              flush_opcode;
  logic              flush_format;
  logic              write_done;
  logic              read_done;
  logic              step_done;
  logic              guard_hit;
  logic              release_due;
  logic              release_now;
  logic [SURV_W-1:0] surv_q;
  logic [SURV_W-1:0] surv_d;

  assign opcode_end = bit_valid && (frame_q.mode == MODE_OPCODE) && (frame_q.count == COUNT_W'(OPCODE_W - 1));
  assign known_opcode = (window == OPC_BCR) || (window == OPC_ECR) || (window == OPC_SRESET) ||
      (window == OPC_NSTART) || (window == OPC_WRITE) || (window == OPC_READ) ||
      (window == OPC_STEP);
  assign marker_slot = (frame_q.count[GROUP_POS_W-1:0] == '0);
  assign frame_last = (frame_q.mode == MODE_WRITE) ? (frame_q.count == COUNT_W'(WRITE_BITS - 1)) :
      (frame_q.count == COUNT_W'(READ_BITS - 1));
  assign write_good = (payload_now[WRITE_PADS-1:0] == '0) && !(^payload_now[PAYLOAD_W-1:WRITE_PADS]);
  assign read_good = (payload_now[READ_PADS-1:0] == '0) && !(^payload_now[READ_TOP:READ_PADS]);
  assign step_good = (payload_now[STEP_PADS-1:0] == '0) && !(^payload_now[READ_TOP:STEP_PADS]);
  assign step_last = bit_valid && (frame_q.mode == MODE_STEP) && frame_last;
  assign step_done = step_last && step_good;

  always_comb begin
    frame_d      = frame_q;
    flush_opcode = 1'b0;
    flush_format = 1'b0;
    write_done   = 1'b0;
    read_done    = 1'b0;
    guard_hit    = 1'b0;
    release_now  = 1'b0;

    if (bit_valid) begin
      unique case (frame_q.mode)
        MODE_IDLE: begin
          if (cmd_bit) frame_d = '{MODE_OPCODE, COUNT_W'(1)};
        end

        MODE_OPCODE: begin
          frame_d.count = frame_q.count + 1'b1;
          if (opcode_end) begin
            if (window == OPC_WRITE) frame_d.mode = MODE_WRITE;
            else if (window == OPC_READ) frame_d.mode = MODE_READ;
            else if (window == OPC_STEP) frame_d.mode = MODE_STEP;
            else if (known_opcode) frame_d = '{MODE_IDLE, COUNT_W'(0)};
            else flush_opcode = 1'b1;
          end
        end

        MODE_WRITE, MODE_READ, MODE_STEP: begin
          frame_d.count = frame_q.count + 1'b1;
          if (marker_slot && !cmd_bit) begin
            flush_format = 1'b1;
          end else if (frame_last) begin
            frame_d = '{MODE_IDLE, COUNT_W'(0)};
            if (frame_q.mode == MODE_WRITE) begin
              write_done   = write_good;
              flush_format = !write_good;
            end else if (frame_q.mode == MODE_READ) begin
              read_done    = read_good;
              flush_format = !read_good;
            end else begin
              flush_format = !step_good;
            end
          end
        end

        MODE_GUARD: begin
          guard_hit = cmd_bit && !history[0];
          if (cmd_bit) frame_d.count = '0;
          else if (frame_q.count == COUNT_W'(IDLE_GUARD - 1)) frame_d = '{MODE_IDLE, COUNT_W'(0)};
          else frame_d.count = frame_q.count + 1'b1;
        end

        // An upset that the vote could not mask lands here, so treat it as a flushed frame.
        default: frame_d = '{MODE_GUARD, COUNT_W'(0)};
      endcase

      if (flush_opcode || flush_format) frame_d = '{MODE_GUARD, COUNT_W'(0)};
    end

    release_now = release_due && (frame_d.mode != MODE_IDLE);
    if (release_now) frame_d = '{MODE_GUARD, COUNT_W'(0)};
  end

  // SURVEILLANCE
  // The 171-crossing limit is taken from The ATLAS TRT Electronics, section 2.4.4 (Command decoder). The
  // counter also runs through the guard, so a line that never goes idle is reported periodically.
  assign release_due = bit_valid && (frame_q.mode != MODE_IDLE) &&
      (surv_q == SURV_W'(SURVEILLANCE - 1));

  always_comb begin
    surv_d = surv_q;
    if (bit_valid) begin
      if (frame_q.mode == MODE_IDLE) surv_d = cmd_bit ? SURV_W'(1) : '0;
      else if (release_due) surv_d = '0;
      else surv_d = surv_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bit_valid && (frame_q.mode inside {MODE_WRITE, MODE_READ, MODE_STEP}) && !marker_slot) begin
      payload <= payload_now[PAYLOAD_W-2:0];
    end
  end

  // FAST COMMANDS
  logic [NUM_FAST-1:0] fast_copy  [3];
  logic [NUM_FAST-1:0] fast_voted;

  for (genvar i = 0; i < 3; i++) begin : g_fast
    ulm_cmd_fast_dec #(
        .FAST_W(NUM_FAST)
    ) u_dec (
        .clk       (clk),
        .rst_n     (rst_n),
        .opcode_end(opcode_end),
        .window    (window),
        .fast      (fast_copy[i])
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_vote3 #(
      .WIDTH(NUM_FAST)
  ) u_fast_vote (
      .a       (fast_copy[0]),
      .b       (fast_copy[1]),
      .c       (fast_copy[2]),
      .y       (fast_voted),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fast.bcr          = fast_voted[FAST_BCR];
  assign fast.ecr          = fast_voted[FAST_ECR];
  assign fast.soft_reset   = fast_voted[FAST_SRESET];
  assign fast.nibble_start = fast_voted[FAST_NSTART];

  // SCAN STEP
  // The step number is held in the triplicated register from the parity check on. A flip in the
  // payload shift register before that is caught by the parity.
  typedef struct packed {
    logic              pulse;
    logic [STEP_W-1:0] number;
  } step_t;

  step_t step_q;
  step_t step_d;

  always_comb begin
    step_d       = step_q;
    step_d.pulse = step_done;
    if (step_done) step_d.number = payload_now[READ_TOP-:STEP_W];
  end

  assign fast.scan_step    = step_q.pulse;
  assign fast.step         = step_q.number;
  assign reg_bus.step_seen = step_q.pulse;

  // FLUSH PULSE
  // A single flop is enough here because a spurious pulse only marks the scan step uncertain.
  always_ff @(posedge clk) begin
    if (!rst_n) fast.flush <= 1'b0;
    else fast.flush <= flush_opcode || flush_format || release_now;
  end

  // REGISTER ACCESS
  logic [CHIP_ID_W-1:0] write_chip;
  logic [CHIP_ID_W-1:0] read_chip;
  logic                 line_busy;
  logic [   LINE_W-1:0] line_count;
  logic                 line_busy_d;
  logic [   LINE_W-1:0] line_count_d;
  logic                 read_refused;
  logic                 read_taken;
  logic                 read_own;
  logic                 write_own;

  assign write_chip   = payload_now[PAYLOAD_W-1-:CHIP_ID_W];
  assign read_chip    = payload_now[READ_TOP-:CHIP_ID_W];
  assign read_refused = read_done && line_busy && (line_count + 1'b1 <= LAST_FREE_START);
  assign read_taken   = read_done && !read_refused;
  assign read_own     = read_taken && (read_chip == chip_id);
  assign write_own    = write_done && (write_chip == chip_id);

  // A wrong error pulse costs one count, so only the access itself is triplicated below.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_bus.err_parity  <= 1'b0;
      reg_bus.err_release <= 1'b0;
      reg_bus.err_guard   <= 1'b0;
      reg_bus.err_busy    <= 1'b0;
      reg_bus.err_opcode  <= 1'b0;
    end else begin
      reg_bus.err_opcode  <= flush_opcode;
      reg_bus.err_parity  <= flush_format;
      reg_bus.err_release <= release_now;
      reg_bus.err_guard   <= guard_hit;
      reg_bus.err_busy    <= read_refused;
    end
  end

  typedef struct packed {
    logic                  wr;
    logic                  rd;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } access_t;

  access_t access_q;
  access_t access_d;

  always_comb begin
    access_d    = access_q;
    access_d.wr = write_own;
    access_d.rd = read_own;
    if (write_own) begin
      access_d.addr  = payload_now[PAYLOAD_W-1-CHIP_ID_W-:REG_ADDR_W];
      access_d.wdata = payload_now[REG_DATA_W+WRITE_PADS:WRITE_PADS+1];
    end else if (read_own) begin
      access_d.addr = payload_now[READ_TOP-CHIP_ID_W-:REG_ADDR_W];
    end
  end

  assign reg_bus.wr    = access_q.wr;
  assign reg_bus.rd    = access_q.rd;
  assign reg_bus.addr  = access_q.addr;
  assign reg_bus.wdata = access_q.wdata;

  // LINE BUSY WINDOW
  always_comb begin
    line_busy_d  = line_busy;
    line_count_d = line_count;
    if (read_taken) begin
      line_busy_d  = 1'b1;
      line_count_d = '0;
    end else if (bit_valid && line_busy) begin
      line_count_d = line_count + 1'b1;
      if (line_count == LINE_W'(RDBK_BUSY)) line_busy_d = 1'b0;
    end
  end

  // READ-BACK
  typedef struct packed {
    logic                   data_wait;  // read issued, data not yet returned
    logic                   armed;
    logic [1:0]             wait_left;  // crossings to the preamble
    logic [RDBK_LEFT_W-1:0] bits_left;
  } rdbk_t;

  rdbk_t rdbk_q;
  rdbk_t rdbk_d;
  logic  rdbk_start;

  assign rdbk_start = ctx.xing && rdbk_q.armed && rdbk_q.wait_left == 2'd1;

  always_comb begin
    rdbk_d = rdbk_q;
    if (reg_bus.rd) rdbk_d.data_wait = 1'b1;
    else if (reg_bus.rvalid) rdbk_d.data_wait = 1'b0;

    if (read_own) begin
      rdbk_d.armed     = 1'b1;
      rdbk_d.wait_left = 2'(RDBK_GAP);
    end else if (ctx.xing && rdbk_q.armed) begin
      rdbk_d.wait_left = rdbk_q.wait_left - 1'b1;
      if (rdbk_q.wait_left == 2'd1) rdbk_d.armed = 1'b0;
    end

    if (rdbk_start) rdbk_d.bits_left = RDBK_LEFT_W'(RDBK_BITS - 1);
    else if (ctx.xing && rdbk_q.bits_left != '0) rdbk_d.bits_left = rdbk_q.bits_left - 1'b1;
  end

  // READ-BACK DATA
  // The read data, the shifter and the line outputs are triplicated. The outputs change in the
  // cycle after a crossing, and the enable is rewritten in every crossing.
  typedef struct packed {
    logic [REG_DATA_W-1:0] hold;
    logic [RDBK_BITS-2:0]  shift;
    logic                  out;
    logic                  oe;
  } rdbk_data_t;

  rdbk_data_t rdbk_data_d;
  rdbk_data_t rdbk_data_q;

  always_comb begin
    rdbk_data_d = rdbk_data_q;
    if (rdbk_q.data_wait && reg_bus.rvalid) rdbk_data_d.hold = reg_bus.rdata;
    if (ctx.xing) begin
      if (rdbk_start) begin
        rdbk_data_d.out   = PREAMBLE[2];
        rdbk_data_d.oe    = 1'b1;
        rdbk_data_d.shift = {PREAMBLE[1:0], rdbk_data_q.hold};
      end else if (rdbk_q.bits_left != '0) begin
        rdbk_data_d.out   = rdbk_data_q.shift[RDBK_BITS-2];
        rdbk_data_d.oe    = 1'b1;
        rdbk_data_d.shift = {rdbk_data_q.shift[RDBK_BITS-3:0], 1'b0};
      end else begin
        rdbk_data_d.out = 1'b0;
        rdbk_data_d.oe  = 1'b0;
      end
    end
  end

  assign rdbk_out = rdbk_data_q.out;
  assign rdbk_oe  = rdbk_data_q.oe;

  // TRIPLICATED LINE CONTROL
  assign bit_valid_d = ctx.xing;

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH(1)
  ) u_bit_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (bit_valid_d),
      .q       (bit_valid),
      .mismatch()
  );

  ulm_tmr_reg #(
      .WIDTH(SURV_W)
  ) u_surv (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (surv_d),
      .q       (surv_q),
      .mismatch()
  );

  ulm_tmr_reg #(
      .WIDTH(1 + LINE_W)
  ) u_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({line_busy_d, line_count_d}),
      .q       ({line_busy, line_count}),
      .mismatch()
  );

  ulm_tmr_reg #(
      .WIDTH($bits(access_t))
  ) u_access (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (access_d),
      .q       (access_q),
      .mismatch()
  );

  ulm_tmr_reg #(
      .WIDTH($bits(step_t))
  ) u_step (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (step_d),
      .q       (step_q),
      .mismatch()
  );

  ulm_tmr_reg #(
      .WIDTH($bits(rdbk_t))
  ) u_rdbk (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (rdbk_d),
      .q       (rdbk_q),
      .mismatch()
  );

  ulm_tmr_reg #(
      .WIDTH($bits(rdbk_data_t))
  ) u_rdbk_data (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (rdbk_data_d),
      .q       (rdbk_data_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
