// Testbench of the command receiver against a bit-level model of the command line.

// One copy of a triplicated register of chip 0 inverted for one cycle
`define TB_RX_FLIP(PATH) \
  begin \
    flip_value = 128'(PATH); \
    force PATH = ~flip_value; \
    @(negedge clk); \
    release PATH; \
  end

`define TB_RX_FLIP_COPY(BASE, GEN, K) \
  case (K) \
    0: `TB_RX_FLIP(BASE.GEN[0].u_copy.state) \
    1: `TB_RX_FLIP(BASE.GEN[1].u_copy.state) \
    default: `TB_RX_FLIP(BASE.GEN[2].u_copy.state) \
  endcase

module tb_cmd_rx;
  import ulm_pkg::*;

  localparam int NUM_DUT = 2;
  localparam logic [CHIP_ID_W-1:0] CHIP_A = 5'h05;
  localparam logic [CHIP_ID_W-1:0] CHIP_B = 5'h12;
  localparam logic [CHIP_ID_W-1:0] CHIP_OTHER = 5'h1C;
  localparam longint WATCHDOG = 2_000_000;
  localparam int FAST_LATENCY = 2;

  // EXPECTED OUTPUTS OF ONE CROSSING
  typedef struct {
    logic [3:0] fast;  // {nibble_start, soft_reset, ecr, bcr}
    logic wr;
    logic [REG_ADDR_W-1:0] wr_addr;
    logic [REG_DATA_W-1:0] wr_data;
    logic rd;
    logic [REG_ADDR_W-1:0] rd_addr;
    logic [4:0] errors;  // {opcode, parity, release, guard, busy}
    logic step;
    logic [SCAN_STEP_W-1:0] step_number;
    logic flush;
  } outcome_t;

  // BIT-LEVEL MODEL OF ONE CHIP
  class cmd_model;
    localparam int IDLE = 0;
    localparam int FRAME = 1;
    localparam int GUARD = 2;

    logic [CHIP_ID_W-1:0] chip;
    int mode;
    bit frame[$];
    int frame_len;
    bit is_step;
    int guard_count;
    bit [7:0] history;
    longint surv_start;
    longint busy_end;
    logic [REG_DATA_W-1:0] mirror[1 << REG_ADDR_W];
    bit line_bit[longint];  // crossing -> bit driven while rdbk_oe is high

    function new(logic [CHIP_ID_W-1:0] id);
      chip = id;
      for (int a = 0; a < (1 << REG_ADDR_W); a++) begin
        mirror[a] = (32'h9E37_79B9 * (32'(a) + 32'd1)) ^ {27'd0, id};
      end
      reset();
    endfunction

    function void reset();
      mode        = GUARD;
      frame       = {};
      frame_len   = 0;
      guard_count = 0;
      history     = '0;
      surv_start  = 0;
      busy_end    = -1000;
      line_bit.delete();
    endfunction

    static function bit valid_opcode(bit [7:0] op);
      return op inside {OPC_BCR, OPC_ECR, OPC_SRESET, OPC_NSTART, OPC_WRITE, OPC_READ, OPC_STEP};
    endfunction

    function void enter_guard();
      mode        = GUARD;
      guard_count = 0;
    endfunction

    function outcome_t step(longint c, bit b);
      outcome_t out;
      out     = '{default: '0};
      history = {history[6:0], b};
      case (mode)
        IDLE: begin
          if (b) begin
            mode       = FRAME;
            frame      = {b};
            is_step    = 0;
            surv_start = c;
          end
        end
        FRAME: begin
          frame.push_back(b);
          if (frame.size() == OPCODE_W) begin
            case (history)
              OPC_BCR: begin
                out.fast[0] = 1;
                mode = IDLE;
              end
              OPC_ECR: begin
                out.fast[1] = 1;
                mode = IDLE;
              end
              OPC_SRESET: begin
                out.fast[2] = 1;
                mode = IDLE;
              end
              OPC_NSTART: begin
                out.fast[3] = 1;
                mode = IDLE;
              end
              OPC_WRITE: frame_len = 64;
              OPC_READ:  frame_len = 32;
              OPC_STEP: begin
                frame_len = 32;
                is_step   = 1;
              end
              default: begin
                out.errors[4] = 1;
                enter_guard();
              end
            endcase
          end else if (frame.size() > OPCODE_W) begin
            if ((frame.size() - 1) % 8 == 0 && !b) begin
              out.errors[3] = 1;
              enter_guard();
            end else if (frame.size() == frame_len) begin
              finish(c, out);
            end
          end
        end
        default: begin
          if (b && !history[1]) out.errors[1] = 1;
          if (b) guard_count = 0;
          else guard_count++;
          if (guard_count == IDLE_GUARD) mode = IDLE;
        end
      endcase
      if (mode != IDLE && c - surv_start == longint'(SURVEILLANCE) - 1) begin
        out.errors[2] = 1;
        enter_guard();
        surv_start = c + 1;
      end
      out.flush = out.errors[4] || out.errors[3] || out.errors[2];
      return out;
    endfunction

    function void finish(longint c, ref outcome_t out);
      bit payload[$];
      bit parity;
      logic [CHIP_ID_W-1:0] id;
      logic [REG_ADDR_W-1:0] addr;
      logic [REG_DATA_W-1:0] data;
      logic [RDBK_BITS-1:0] word;
      for (int i = OPCODE_W; i < frame.size(); i++) if (i % 8 != 0) payload.push_back(frame[i]);
      mode = IDLE;
      for (int i = 0; i < CHIP_ID_W; i++) id[CHIP_ID_W-1-i] = payload[i];
      for (int i = 0; i < REG_ADDR_W; i++) addr[REG_ADDR_W-1-i] = payload[CHIP_ID_W+i];
      if (frame_len == 64) begin
        for (int i = 0; i < REG_DATA_W; i++) data[REG_DATA_W-1-i] = payload[15+i];
        parity = 0;
        for (int i = 0; i < 48; i++) parity ^= payload[i];
        if (parity || payload[48]) begin
          out.errors[3] = 1;
          enter_guard();
        end else if (id == chip) begin
          out.wr       = 1;
          out.wr_addr  = addr;
          out.wr_data  = data;
          mirror[addr] = data;
        end
      end else if (is_step) begin
        parity = 0;
        for (int i = 0; i <= SCAN_STEP_W; i++) parity ^= payload[i];
        for (int i = SCAN_STEP_W + 1; i < 21; i++) parity |= payload[i];
        if (parity) begin
          out.errors[3] = 1;
          enter_guard();
        end else begin
          out.step = 1;
          for (int i = 0; i < SCAN_STEP_W; i++) out.step_number[SCAN_STEP_W-1-i] = payload[i];
        end
      end else begin
        parity = 0;
        for (int i = 0; i < 16; i++) parity ^= payload[i];
        for (int i = 16; i < 21; i++) parity |= payload[i];
        if (parity) begin
          out.errors[3] = 1;
          enter_guard();
        end else if (c + longint'(RDBK_GAP) <= busy_end) begin
          out.errors[0] = 1;
        end else begin
          busy_end = c + longint'(RDBK_BUSY);
          if (id == chip) begin
            out.rd      = 1;
            out.rd_addr = addr;
            word        = {3'b101, mirror[addr]};
            for (int k = 0; k < RDBK_BITS; k++)
            line_bit[c+longint'(RDBK_GAP)+longint'(k)] = word[RDBK_BITS-1-k];
          end
        end
      end
    endfunction
  endclass

  // CLOCK AND DUTS
  logic clk;
  logic rst_n;
  logic cmd_in;
  logic [NUM_DUT-1:0] rdbk_out;
  logic [NUM_DUT-1:0] rdbk_oe;

  ulm_ctx_if ctx_bus ();
  ulm_fast_if fast[NUM_DUT] ();
  ulm_reg_if reg_bus[NUM_DUT] ();

  localparam logic [CHIP_ID_W-1:0] CHIPS[NUM_DUT] = '{CHIP_A, CHIP_B};

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar d = 0; d < NUM_DUT; d++) begin : g_dut
    ulm_cmd_rx u_dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .chip_id (CHIPS[d]),
        .cmd_in  (cmd_in),
        .ctx     (ctx_bus),
        .rdbk_out(rdbk_out[d]),
        .rdbk_oe (rdbk_oe[d]),
        .fast    (fast[d]),
        .reg_bus (reg_bus[d])
    );

    tb_cmd_rx_regs #(
        .CHIP(CHIPS[d])
    ) u_regs (
        .clk    (clk),
        .rst_n  (rst_n),
        .reg_bus(reg_bus[d])
    );
  end

  // Observed outputs, flattened per chip.
  logic [3:0] obs_fast[NUM_DUT];
  logic obs_wr[NUM_DUT];
  logic obs_rd[NUM_DUT];
  logic [REG_ADDR_W-1:0] obs_addr[NUM_DUT];
  logic [REG_DATA_W-1:0] obs_wdata[NUM_DUT];
  logic [4:0] obs_err[NUM_DUT];
  logic obs_step[NUM_DUT];
  logic obs_step_seen[NUM_DUT];
  logic [SCAN_STEP_W-1:0] obs_step_number[NUM_DUT];
  logic obs_flush[NUM_DUT];

  for (genvar d = 0; d < NUM_DUT; d++) begin : g_obs
    assign obs_fast[d] = {fast[d].nibble_start, fast[d].soft_reset, fast[d].ecr, fast[d].bcr};
    assign obs_wr[d] = reg_bus[d].wr;
    assign obs_rd[d] = reg_bus[d].rd;
    assign obs_addr[d] = reg_bus[d].addr;
    assign obs_wdata[d] = reg_bus[d].wdata;
    assign obs_err[d] = {
      reg_bus[d].err_opcode,
      reg_bus[d].err_parity,
      reg_bus[d].err_release,
      reg_bus[d].err_guard,
      reg_bus[d].err_busy
    };
    assign obs_step[d] = fast[d].scan_step;
    assign obs_step_seen[d] = reg_bus[d].step_seen;
    assign obs_step_number[d] = fast[d].step;
    assign obs_flush[d] = fast[d].flush;
  end

  assign ctx_bus.ctx        = '0;
  assign ctx_bus.soft_reset = 1'b0;

  // STIMULUS AND CHECK STATE
  cmd_model model[NUM_DUT];
  bit line_q[$];
  int errors;
  longint cycle;
  longint crossing;
  longint xing_cycle;
  int phase_count;
  bit running;
  bit release_reset;
  bit pulse_reset;
  longint reset_exit_cycle;
  outcome_t expected[NUM_DUT];
  bit seen_any[NUM_DUT];
  int count_fast[NUM_DUT][4];
  int count_wr[NUM_DUT];
  int count_rd[NUM_DUT];
  int count_err[NUM_DUT][5];
  int count_rdbk_bits[NUM_DUT];
  int count_step[NUM_DUT];
  int count_flush[NUM_DUT];

  function automatic void fail(string msg);
    errors++;
    $error("%s (crossing %0d, cycle %0d)", msg, crossing, cycle);
  endfunction

  // Compare one cycle of DUT outputs with the model's expectation for the current crossing.
  function automatic void observe(int d);
    longint offset;
    bit exp_oe;
    bit exp_out;
    offset  = cycle - xing_cycle;
    exp_oe  = model[d].line_bit.exists(crossing);
    exp_out = exp_oe ? model[d].line_bit[crossing] : 1'b0;
    if (rdbk_oe[d] !== exp_oe || rdbk_out[d] !== exp_out) begin
      fail($sformatf(
           "chip %0d read-back oe %b out %b, expected %b %b",
           d,
           rdbk_oe[d],
           rdbk_out[d],
           exp_oe,
           exp_out
           ));
    end
    if (rdbk_oe[d]) count_rdbk_bits[d]++;
    if (obs_step_seen[d] !== obs_step[d])
      fail($sformatf("chip %0d step_seen apart from scan_step", d));
    if (obs_fast[d] != '0 || obs_wr[d] || obs_rd[d] || obs_err[d] != '0 || obs_step[d] ||
        obs_flush[d]) begin
      if (offset != longint'(FAST_LATENCY)) begin
        fail($sformatf("chip %0d output pulse %0d cycles after xing", d, offset));
      end else begin
        seen_any[d] = 1;
        if (obs_fast[d] != expected[d].fast)
          fail($sformatf("chip %0d fast %b, expected %b", d, obs_fast[d], expected[d].fast));
        if (obs_err[d] != expected[d].errors)
          fail($sformatf("chip %0d errors %b, expected %b", d, obs_err[d], expected[d].errors));
        if (obs_wr[d] != expected[d].wr) fail($sformatf("chip %0d wr %b", d, obs_wr[d]));
        if (obs_rd[d] != expected[d].rd) fail($sformatf("chip %0d rd %b", d, obs_rd[d]));
        if (obs_wr[d] && expected[d].wr &&
            (obs_addr[d] != expected[d].wr_addr || obs_wdata[d] != expected[d].wr_data)) begin
          fail($sformatf(
               "chip %0d write %h=%h, expected %h=%h",
               d,
               obs_addr[d],
               obs_wdata[d],
               expected[d].wr_addr,
               expected[d].wr_data
               ));
        end
        if (obs_rd[d] && expected[d].rd && obs_addr[d] != expected[d].rd_addr)
          fail($sformatf("chip %0d read %h, expected %h", d, obs_addr[d], expected[d].rd_addr));
        if (obs_step[d] != expected[d].step) fail($sformatf("chip %0d step %b", d, obs_step[d]));
        if (obs_step[d] && expected[d].step && obs_step_number[d] != expected[d].step_number) begin
          fail($sformatf(
               "chip %0d step %h, expected %h", d, obs_step_number[d], expected[d].step_number));
        end
        if (obs_flush[d] != expected[d].flush)
          fail($sformatf("chip %0d flush %b", d, obs_flush[d]));
        count_step[d] += int'(obs_step[d]);
        count_flush[d] += int'(obs_flush[d]);
        for (int k = 0; k < 4; k++) count_fast[d][k] += int'(obs_fast[d][k]);
        for (int k = 0; k < 5; k++) count_err[d][k] += int'(obs_err[d][k]);
        count_wr[d] += int'(obs_wr[d]);
        count_rd[d] += int'(obs_rd[d]);
      end
    end
  endfunction

  function automatic void close_crossing(int d);
    bit any;
    any = expected[d].fast != '0 || expected[d].wr || expected[d].rd || expected[d].errors != '0 ||
        expected[d].step || expected[d].flush;
    if (any && !seen_any[d]) begin
      fail($sformatf(
           "chip %0d missed fast %b wr %b rd %b errors %b step %b flush %b",
           d,
           expected[d].fast,
           expected[d].wr,
           expected[d].rd,
           expected[d].errors,
           expected[d].step,
           expected[d].flush
           ));
    end
  endfunction

  // One xing every twelve cycles, driven and checked on the falling edge.
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    // Reset ends in the same cycle as a xing, so the first crossing after reset is checked.
    if (release_reset) begin
      rst_n            = 1'b1;
      release_reset    = 0;
      reset_exit_cycle = cycle;
    end
    if (!rst_n) begin
      for (int d = 0; d < NUM_DUT; d++) begin
        if (rdbk_oe[d] !== 1'b0 || rdbk_out[d] !== 1'b0 || obs_fast[d] !== '0 ||
            obs_wr[d] !== 1'b0 || obs_rd[d] !== 1'b0 || obs_err[d] !== '0 ||
            obs_step[d] !== 1'b0 || obs_step_seen[d] !== 1'b0 || obs_flush[d] !== 1'b0) begin
          if (cycle > 2) fail($sformatf("chip %0d outputs not low in reset", d));
        end
      end
      ctx_bus.xing <= 1'b0;
    end else begin
      if (running) for (int d = 0; d < NUM_DUT; d++) observe(d);
      if (phase_count == 0) begin
        if (running) for (int d = 0; d < NUM_DUT; d++) close_crossing(d);
        running = 1;
        crossing++;
        xing_cycle = cycle;
        cmd_in <= line_q.size() != 0 ? line_q.pop_front() : 1'b0;
        ctx_bus.xing <= 1'b1;
      end else begin
        ctx_bus.xing <= 1'b0;
      end
      phase_count = (phase_count == NUM_PHASES - 1) ? 0 : phase_count + 1;
      // One low cycle of rst_n, released at the next falling edge with a new crossing
      if (pulse_reset) begin
        pulse_reset   = 0;
        rst_n         = 1'b0;
        release_reset = 1;
        ctx_bus.xing <= 1'b0;
        line_q        = {};
        running       = 0;
        phase_count   = 0;
        for (int d = 0; d < NUM_DUT; d++) model[d].reset();
      end
    end
  end

  // The model sees the bit in the xing cycle itself.
  always @(posedge clk) begin
    if (rst_n && ctx_bus.xing) begin
      for (int d = 0; d < NUM_DUT; d++) begin
        expected[d] = model[d].step(crossing, cmd_in);
        seen_any[d] = 0;
      end
    end
  end

  // FRAME ENCODER
  function automatic void push_bits(logic [63:0] value, int width);
    for (int i = width - 1; i >= 0; i--) line_q.push_back(value[i]);
  endfunction

  function automatic void push_idle(int n);
    repeat (n) line_q.push_back(1'b0);
  endfunction

  function automatic void push_groups(bit payload[$], int bad_marker);
    for (int g = 0; g < payload.size() / GROUP_PAYLOAD_W; g++) begin
      line_q.push_back(g != bad_marker);
      for (int i = 0; i < GROUP_PAYLOAD_W; i++) line_q.push_back(payload[g*GROUP_PAYLOAD_W+i]);
    end
  endfunction

  function automatic void push_write(logic [CHIP_ID_W-1:0] id, logic [REG_ADDR_W-1:0] addr,
                                     logic [REG_DATA_W-1:0] data, bit bad_parity = 0, bit pad = 0,
                                     int bad_marker = -1);
    bit payload[$];
    logic [48:0] fields;
    fields = {id, addr, data, (^{id, addr, data}) ^ bad_parity, pad};
    for (int i = 48; i >= 0; i--) payload.push_back(fields[i]);
    push_bits(64'(OPC_WRITE), OPCODE_W);
    push_groups(payload, bad_marker);
  endfunction

  function automatic void push_read(logic [CHIP_ID_W-1:0] id, logic [REG_ADDR_W-1:0] addr,
                                    bit bad_parity = 0, logic [4:0] pads = '0, int bad_marker = -1);
    bit payload[$];
    logic [20:0] fields;
    fields = {id, addr, (^{id, addr}) ^ bad_parity, pads};
    for (int i = 20; i >= 0; i--) payload.push_back(fields[i]);
    push_bits(64'(OPC_READ), OPCODE_W);
    push_groups(payload, bad_marker);
  endfunction

  function automatic void push_step(logic [SCAN_STEP_W-1:0] number, bit bad_parity = 0,
                                    logic [3:0] pads = '0, int bad_marker = -1);
    bit payload[$];
    logic [20:0] fields;
    fields = {number, (^number) ^ bad_parity, pads};
    for (int i = 20; i >= 0; i--) payload.push_back(fields[i]);
    push_bits(64'(OPC_STEP), OPCODE_W);
    push_groups(payload, bad_marker);
  endfunction

  function automatic void push_fast(logic [OPCODE_W-1:0] op);
    push_bits(64'(op), OPCODE_W);
  endfunction

  task automatic drain(int extra = 4);
    wait (line_q.size() == 0);
    repeat (extra * NUM_PHASES) @(posedge clk);
  endtask

  function automatic int total_err(int d, int k);
    return count_err[d][k];
  endfunction

  task automatic expect_counts(string what, int d, int fast_n, int wr_n, int rd_n, int opcode_n,
                               int parity_n, int release_n, int guard_n, int busy_n);
    int got [8];
    int want[8];
    got = '{
        count_fast[d][0] + count_fast[d][1] + count_fast[d][2] + count_fast[d][3],
        count_wr[d],
        count_rd[d],
        count_err[d][4],
        count_err[d][3],
        count_err[d][2],
        count_err[d][1],
        count_err[d][0]
    };
    want = '{fast_n, wr_n, rd_n, opcode_n, parity_n, release_n, guard_n, busy_n};
    // A negative count is not checked here; the per-crossing comparison still covers it.
    for (int i = 0; i < 8; i++) if (want[i] < 0) got[i] = want[i];
    if (got != want) fail($sformatf("%s chip %0d counts %p, expected %p", what, d, got, want));
  endtask

  task automatic expect_steps(string what, int d, int step_n, int flush_n);
    if (count_step[d] != step_n || count_flush[d] != flush_n) begin
      fail($sformatf(
           "%s chip %0d steps %0d flushes %0d, expected %0d %0d",
           what,
           d,
           count_step[d],
           count_flush[d],
           step_n,
           flush_n
           ));
    end
  endtask

  task automatic clear_counts();
    for (int d = 0; d < NUM_DUT; d++) begin
      count_fast[d] = '{default: 0};
      count_err[d] = '{default: 0};
      count_wr[d] = 0;
      count_rd[d] = 0;
      count_rdbk_bits[d] = 0;
      count_step[d] = 0;
      count_flush[d] = 0;
    end
  endtask

  // Line never driven by two chips at once.
  always @(posedge clk) begin
    if (rst_n && rdbk_oe[0] && rdbk_oe[1]) fail("both chips drive the read-back line");
  end

  // TESTS
  task automatic test_fast();
    logic [OPCODE_W-1:0] codes[4] = '{OPC_BCR, OPC_ECR, OPC_SRESET, OPC_NSTART};
    clear_counts();
    foreach (codes[i]) begin
      push_idle(3);
      push_fast(codes[i]);
    end
    foreach (codes[i]) push_fast(codes[i]);  // back to back
    drain();
    for (int d = 0; d < NUM_DUT; d++) begin
      expect_counts("fast", d, 8, 0, 0, 0, 0, 0, 0, 0);
      for (int k = 0; k < 4; k++)
      if (count_fast[d][k] != 2)
        fail($sformatf("fast command %0d seen %0d times", k, count_fast[d][k]));
    end
  endtask

  task automatic test_register();
    clear_counts();
    push_write(CHIP_A, 10'h011, 32'hCAFE_0001);
    push_write(CHIP_B, 10'h011, 32'hBEEF_0002);
    push_write(CHIP_OTHER, 10'h011, 32'h0000_0003);
    push_idle(2);
    push_read(CHIP_A, 10'h011);
    push_idle(40);
    push_read(CHIP_B, 10'h011);
    push_idle(40);
    push_read(CHIP_OTHER, 10'h011);
    push_idle(40);
    push_read(CHIP_A, 10'h3FF);
    drain(45);
    expect_counts("register", 0, 0, 1, 2, 0, 0, 0, 0, 0);
    expect_counts("register", 1, 0, 1, 1, 0, 0, 0, 0, 0);
    if (count_rdbk_bits[0] != 2 * RDBK_BITS * NUM_PHASES - 0)
      fail($sformatf("chip 0 drove %0d cycles", count_rdbk_bits[0]));
  endtask

  task automatic test_flush();
    clear_counts();
    push_fast(8'hC6);  // one bit from BCR
    push_idle(IDLE_GUARD);
    push_write(CHIP_A, 10'h012, 32'h1234_5678, 1);
    push_idle(IDLE_GUARD);
    push_read(CHIP_A, 10'h012, 1);
    push_idle(IDLE_GUARD);
    for (int g = 0; g < 7; g++) begin
      push_write(CHIP_A, 10'h013, 32'h0F0F_0F0F, 0, 0, g);
      push_idle(IDLE_GUARD + 8);
    end
    for (int g = 0; g < 3; g++) begin
      push_read(CHIP_A, 10'h013, 0, '0, g);
      push_idle(IDLE_GUARD + 8);
    end
    push_write(CHIP_A, 10'h014, 32'h0000_0001, 0, 1);
    push_idle(IDLE_GUARD);
    for (int p = 0; p < 5; p++) begin
      push_read(CHIP_A, 10'h014, 0, 5'(1 << p));
      push_idle(IDLE_GUARD);
    end
    drain();
    expect_counts("flush", 0, 0, 0, 0, 1, 18, 0, -1, 0);
  endtask

  // Steps act in every chip and are checked like a read, with a four-bit pad.
  task automatic test_step();
    clear_counts();
    push_step(16'h0000);
    push_idle(2);
    push_step(16'hFFFF);
    push_step(16'h8001);  // back to back
    push_fast(OPC_BCR);
    push_step(16'h7E5A);
    push_idle(3);
    push_read(CHIP_A, 10'h011);
    push_step(16'h1234);  // during the read-back
    push_idle(40);
    drain(45);
    for (int d = 0; d < NUM_DUT; d++) begin
      expect_counts("step", d, 1, 0, d == 0 ? 1 : 0, 0, 0, 0, 0, 0);
      expect_steps("step", d, 5, 0);
    end

    clear_counts();
    push_step(16'h0F0F, 1);
    push_idle(IDLE_GUARD);
    for (int p = 0; p < 4; p++) begin
      push_step(16'h00F1, 0, 4'(1 << p));
      push_idle(IDLE_GUARD);
    end
    for (int g = 0; g < 3; g++) begin
      push_step(16'hA5A5, 0, '0, g);
      push_idle(IDLE_GUARD + 8);
    end
    push_step(16'h0042);
    push_idle(2);
    drain();
    for (int d = 0; d < NUM_DUT; d++) begin
      expect_counts("step flush", d, 0, 0, 0, 0, 8, 0, -1, 0);
      expect_steps("step flush", d, 1, 8);
    end
  endtask

  task automatic test_guard();
    clear_counts();
    push_fast(8'hFF);
    push_idle(IDLE_GUARD - 1);
    push_fast(OPC_BCR);  // lost, counted
    push_idle(IDLE_GUARD);
    push_fast(OPC_ECR);  // accepted
    push_fast(8'h81);
    push_idle(IDLE_GUARD);
    push_read(CHIP_A, 10'h011);  // accepted
    push_idle(40);
    drain();
    // The ones of 8'hFF followed by idle also show the soft reset code 8'hF8 to the guard.
    expect_counts("guard", 0, 1, 0, 1, 2, 0, 0, 2, 0);
  endtask

  task automatic test_surveillance();
    clear_counts();
    repeat (400) line_q.push_back(1'b1);
    push_idle(IDLE_GUARD);
    push_fast(OPC_BCR);
    repeat (40) push_bits(64'h80, 8);
    push_idle(IDLE_GUARD);
    push_fast(OPC_NSTART);
    drain();
    expect_counts("surveillance", 0, 2, 0, 0, 2, 0, 3, -1, 0);
  endtask

  // A flip of any bit of a write frame or of the idle bits around it gives no other command.
  task automatic test_single_flip();
    bit frame[$];
    int fast_before;
    int rd_before;
    int wr_before;
    localparam int MARGIN = 10;
    clear_counts();
    line_q = {};
    push_idle(MARGIN);
    push_write(CHIP_A, 10'h0C7, {OPC_BCR, OPC_ECR, OPC_SRESET, OPC_NSTART});
    push_idle(MARGIN);
    frame  = line_q;
    line_q = {};
    for (int pos = 0; pos < frame.size(); pos++) begin
      bit flipped[$];
      flipped = frame;
      flipped[pos] = !flipped[pos];
      fast_before = count_fast[0][0] + count_fast[0][1] + count_fast[0][2] + count_fast[0][3];
      rd_before = count_rd[0];
      wr_before = count_wr[0];
      line_q = flipped;
      push_idle(2 * IDLE_GUARD);
      drain(2);
      if (count_fast[0][0] + count_fast[0][1] + count_fast[0][2] + count_fast[0][3] != fast_before ||
          count_rd[0] != rd_before) begin
        fail($sformatf("flip at %0d accepted a command", pos));
      end
      if (count_wr[0] != wr_before && (pos >= MARGIN - 1 && pos < MARGIN + 64))
        fail($sformatf("flip at %0d still wrote", pos));
    end
  endtask

  // The same sweep over a read frame and a BCR that follow each other without idle.
  task automatic test_single_flip_read();
    bit frame[$];
    int accepted;
    localparam int MARGIN = 10;
    clear_counts();
    line_q = {};
    push_idle(MARGIN);
    push_read(CHIP_A, 10'h0EE);
    push_fast(OPC_BCR);
    push_idle(MARGIN);
    frame  = line_q;
    line_q = {};
    for (int pos = 0; pos < frame.size(); pos++) begin
      bit flipped[$];
      flipped = frame;
      flipped[pos] = !flipped[pos];
      clear_counts();
      line_q = flipped;
      push_idle(RDBK_BUSY + IDLE_GUARD);
      drain(2);
      accepted = count_fast[0][1] + count_fast[0][2] + count_fast[0][3] + count_wr[0];
      if (accepted != 0 || count_fast[0][0] > 1 || count_rd[0] > 1)
        fail($sformatf("flip at %0d accepted another command", pos));
    end
  endtask

  // Every bit of a step frame followed by a BCR, and the idle bits around them. A flip inside the
  // step loses it with a flush, and no flip gives any other command.
  task automatic test_single_flip_step();
    bit frame[$];
    localparam int MARGIN = 10;
    localparam int STEP_BITS = 32;
    line_q = {};
    push_idle(MARGIN);
    push_step(16'hB3C7);
    push_fast(OPC_BCR);
    push_idle(MARGIN);
    frame  = line_q;
    line_q = {};
    for (int pos = 0; pos < frame.size(); pos++) begin
      bit flipped[$];
      flipped = frame;
      flipped[pos] = !flipped[pos];
      clear_counts();
      line_q = flipped;
      push_idle(2 * IDLE_GUARD);
      drain(2);
      if (count_fast[0][1] + count_fast[0][2] + count_fast[0][3] + count_wr[0] + count_rd[0] != 0 ||
          count_fast[0][0] > 1 || count_step[0] > 1) begin
        fail($sformatf("step flip at %0d accepted another command", pos));
      end
      if (pos >= MARGIN && pos < MARGIN + STEP_BITS && (count_step[0] != 0 || count_flush[0] == 0))
        fail($sformatf(
             "step flip at %0d: %0d steps, %0d flushes", pos, count_step[0], count_flush[0]));
    end
  endtask

  // One upset copy of the frame state or of a fast decoder is outvoted, and a state that the
  // vote cannot mask falls back to the guard.
  logic [9:0] frame_flip;  // frame state width of ulm_cmd_rx

  task automatic test_upset();
    clear_counts();
    push_idle(2);
    push_write(CHIP_A, 10'h016, 32'h0123_4567);
    push_idle(2);
    push_fast(OPC_BCR);
    wait (line_q.size() == 40);
    wait (phase_count == 1);
    @(negedge clk);
    frame_flip = ~g_dut[0].u_dut.g_frame[1].u_copy.state;
    force g_dut[0].u_dut.g_frame[1].u_copy.state = frame_flip;
    force g_dut[0].u_dut.g_fast[2].u_dec.u_copy.state = '1;
    @(negedge clk);
    release g_dut[0].u_dut.g_frame[1].u_copy.state;
    release g_dut[0].u_dut.g_fast[2].u_dec.u_copy.state;
    drain();
    expect_counts("upset", 0, 1, 1, 0, 0, 0, 0, 0, 0);
    wait (phase_count == 4);
    @(negedge clk);
    force g_dut[0].u_dut.g_frame[0].u_copy.state = '1;
    force g_dut[0].u_dut.g_frame[1].u_copy.state = '1;
    force g_dut[0].u_dut.g_frame[2].u_copy.state = '1;
    @(negedge clk);
    release g_dut[0].u_dut.g_frame[0].u_copy.state;
    release g_dut[0].u_dut.g_frame[1].u_copy.state;
    release g_dut[0].u_dut.g_frame[2].u_copy.state;
    // The first idle crossing is taken by the fall-back itself.
    push_idle(IDLE_GUARD + 1);
    push_fast(OPC_ECR);
    drain();
    expect_counts("illegal state", 0, 2, 1, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic test_read_spacing();
    clear_counts();
    push_read(CHIP_A, 10'h011);
    push_read(CHIP_A, 10'h012);  // last bits 32 apart: refused
    push_idle(40);
    push_read(CHIP_A, 10'h011);
    push_read(CHIP_B, 10'h012);  // refused in both chips
    push_idle(40);
    push_read(CHIP_A, 10'h011);
    push_idle(3);
    push_read(CHIP_B, 10'h012);  // 35 apart: refused
    push_idle(40);
    push_read(CHIP_A, 10'h011);
    push_idle(4);
    push_read(CHIP_B, 10'h012);  // 36 apart: accepted, follows at once
    push_idle(4);
    push_read(CHIP_A, 10'h013);
    push_idle(50);
    drain(45);
    expect_counts("read spacing", 0, 0, 0, 5, 0, 0, 0, 0, 3);
    expect_counts("read spacing", 1, 0, 0, 1, 0, 0, 0, 0, 3);
  endtask

  task automatic test_reset();
    clear_counts();
    push_idle(2);
    push_write(CHIP_A, 10'h015, 32'hDEAD_BEEF);
    wait (line_q.size() == 30);
    @(negedge clk);
    rst_n  = 1'b0;
    line_q = {};
    repeat (3 * NUM_PHASES + 5) @(negedge clk);
    for (int d = 0; d < NUM_DUT; d++) model[d].reset();
    running     = 0;
    phase_count = 0;
    // The decoder leaves reset in the idle guard, so this frame is lost and counted.
    push_write(CHIP_A, 10'h015, 32'h0000_5555);
    push_idle(IDLE_GUARD);
    push_write(CHIP_A, 10'h015, 32'h0000_AAAA);
    push_read(CHIP_A, 10'h015);
    release_reset = 1;
    wait (rst_n);
    @(negedge clk);
    if (xing_cycle != reset_exit_cycle) fail("first xing after reset came late");
    drain(45);
    expect_counts("reset", 0, 0, 1, 1, 0, 0, 0, -1, 0);
  endtask

  // One low cycle of rst_n, the given number of cycles into a read-back of ID and never in the
  // first cycle of a crossing. The line falls at once and the next read is served in full.
  task automatic test_reset_in_readback(int delay);
    clear_counts();
    push_idle(2);
    push_read(CHIP_A, REG_ID);
    @(posedge rdbk_oe[0]);
    repeat (delay) @(posedge clk);
    if (phase_count == 0) fail("one-cycle reset placed in the first cycle of a crossing");
    pulse_reset = 1;
    wait (!rst_n);
    wait (rst_n);
    for (int d = 0; d < NUM_DUT; d++)
      if (rdbk_oe[d] !== 1'b0 || rdbk_out[d] !== 1'b0)
        fail($sformatf("chip %0d read-back line still driven after a one-cycle reset", d));
    if (xing_cycle != reset_exit_cycle) fail("first xing after a one-cycle reset came late");
    push_idle(IDLE_GUARD);
    push_read(CHIP_A, REG_ID);
    drain(45);
    expect_counts("one-cycle reset", 0, 0, 0, 2, 0, 0, 0, -1, 0);
    expect_counts("one-cycle reset", 1, 0, 0, 0, 0, 0, 0, -1, 0);
    if (count_rdbk_bits[0] != delay + 1 + RDBK_BITS * NUM_PHASES)
      fail($sformatf("chip 0 drove %0d cycles around a one-cycle reset", count_rdbk_bits[0]));
  endtask

  task automatic test_random(int crossings);
    int n;
    n = 0;
    while (n < crossings) begin
      int kind;
      int first_new;
      first_new = line_q.size();
      kind = $urandom_range(0, 9);
      case (kind)
        0, 1: push_fast(OPC_BCR);
        2: push_fast(($urandom_range(0, 1) != 0) ? OPC_ECR : OPC_NSTART);
        3, 4: push_write(($urandom_range(0, 1) != 0) ? CHIP_A : CHIP_B, 10'($urandom), $urandom);
        5: push_read($urandom_range(0, 2) == 0 ? CHIP_OTHER : CHIP_A, 10'($urandom));
        6: push_read(CHIP_B, 10'($urandom));
        7: push_step(16'($urandom));
        default: push_idle($urandom_range(0, 12));
      endcase
      // occasional single flip in the new bits
      if ($urandom_range(0, 19) == 0 && line_q.size() > first_new) begin
        int at;
        at = first_new + int'($urandom_range(0, line_q.size() - first_new - 1));
        line_q[at] = !line_q[at];
      end
      n += line_q.size() - first_new;
      if (line_q.size() > 200) wait (line_q.size() < 100);
    end
    drain(45);
  endtask

  // Every copy of every triplicated control register is inverted for one cycle at every offset
  // from the crossing strobe while frames, read-backs and a flush go by, with no effect.
  localparam int RX_REGISTERS = 7;
  logic [127:0] flip_value;

  task automatic flip_rx_copy(int register, int copy);
    case (register)
      0: `TB_RX_FLIP_COPY(g_dut[0].u_dut.u_bit_valid, g_copy, copy)
      1: `TB_RX_FLIP_COPY(g_dut[0].u_dut.u_surv, g_copy, copy)
      2: `TB_RX_FLIP_COPY(g_dut[0].u_dut.u_line, g_copy, copy)
      3: `TB_RX_FLIP_COPY(g_dut[0].u_dut.u_access, g_copy, copy)
      4: `TB_RX_FLIP_COPY(g_dut[0].u_dut.u_rdbk, g_copy, copy)
      5: `TB_RX_FLIP_COPY(g_dut[0].u_dut.u_step, g_copy, copy)
      default: `TB_RX_FLIP_COPY(g_dut[0].u_dut, g_frame, copy)
    endcase
  endtask

  task automatic test_control_upset();
    bit done;
    int flips;
    done  = 0;
    flips = 0;
    clear_counts();
    fork
      begin
        for (int r = 0; r < 3; r++) begin
          push_write(CHIP_A, 10'h021 + 10'(r), 32'h5A5A_0000 + 32'(r));
          push_fast(OPC_BCR);
          push_read(CHIP_A, 10'h021 + 10'(r));
          push_idle(2);
          push_fast(OPC_ECR);
          push_step(16'hC0DE + 16'(r));
          push_fast(8'h81);
          push_idle(IDLE_GUARD);
          push_read(CHIP_B, 10'h030);
          push_idle(40);
        end
        drain(45);
        done = 1;
      end
      begin
        while (!done) begin
          int register;
          int offset;
          int copy;
          register = flips % RX_REGISTERS;
          offset = (flips / RX_REGISTERS) % NUM_PHASES;
          copy = (flips + flips / (RX_REGISTERS * NUM_PHASES)) % 3;
          @(negedge clk);
          while (phase_count != offset) @(negedge clk);
          flip_rx_copy(register, copy);
          flips++;
        end
      end
    join
    if (flips < 3 * RX_REGISTERS * NUM_PHASES) fail($sformatf("only %0d flips", flips));
    expect_counts("control upset", 0, 6, 3, 3, 3, 0, 0, -1, 0);
    expect_counts("control upset", 1, 6, 0, 3, 3, 0, 0, -1, 0);
    for (int d = 0; d < NUM_DUT; d++) expect_steps("control upset", d, 3, 3);
    if (count_rdbk_bits[0] != 3 * RDBK_BITS * NUM_PHASES)
      fail($sformatf("chip 0 drove %0d cycles under upsets", count_rdbk_bits[0]));
  endtask

  initial begin
    for (int d = 0; d < NUM_DUT; d++) model[d] = new(CHIPS[d]);
    errors        = 0;
    cycle         = 0;
    crossing      = 0;
    phase_count   = 0;
    running       = 0;
    cmd_in        = 1'b0;
    ctx_bus.phase = '0;
    ctx_bus.xing  = 1'b0;
    pulse_reset   = 0;
    rst_n         = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    push_idle(IDLE_GUARD);

    test_fast();
    test_register();
    test_flush();
    test_guard();
    test_surveillance();
    test_single_flip();
    test_single_flip_read();
    test_step();
    test_single_flip_step();
    test_read_spacing();
    test_upset();
    test_control_upset();
    test_reset_in_readback(5);
    test_reset_in_readback(17);
    test_reset();
    test_random(6000);

    if (errors == 0) $display("RESULT: PASS tb_cmd_rx");
    else $display("RESULT: FAIL tb_cmd_rx (%0d errors)", errors);
    $finish;
  end

endmodule
