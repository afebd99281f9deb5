// Directed test of the register file, coefficient store, error maps and self-test.
`timescale 1ns / 1ps
module tb_regs;
  import ulm_pkg::*;

  localparam int HIST_WORDS = 2 * NUM_SLOTS;
  localparam int NUM_SOURCES = 8;
  localparam int AUX_SRC = 6;  // testbench source of the auxiliary histogram
  localparam int BKG_SRC = 7;  // testbench source of the background counters
  localparam int MAP_PARITY_SRC = NUM_SOURCES + 3;  // error manager source of the map parity event
  localparam int NUM_CODES = NUM_EV_CODES;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles = 0;

  always #1 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // INTERFACES
  ulm_reg_if reg_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_coef_if coef_mu ();
  ulm_coef_if coef_ag ();
  ulm_stat_if stat ();
  ulm_ctx_if ctx_bus ();
  ulm_map_if map_bus ();
  ulm_err_if err_src[NUM_SOURCES] ();
  ulm_rcv_if rcv_mu ();
  ulm_rcv_if rcv_ag ();
  ulm_rcv_if rcv_fmt ();
  logic recovery_pending;
  ulm_bist_if #(.NUM_RAMS(NUM_PORTS)) bist_prx ();
  ulm_bist_if #(.NUM_RAMS(NUM_BANKS)) bist_acc ();
  ulm_bist_if #(.NUM_RAMS(1)) bist_aux ();
  ulm_bist_if #(.NUM_RAMS(2 * NUM_REC_SLOTS)) bist_fmt ();
  ulm_bist_if #(.NUM_RAMS(3)) bist_rf ();
  ulm_bist_if #(.NUM_RAMS(1)) bist_ag ();

  // DESIGN
  ulm_regfile u_regfile (
      .clk    (clk),
      .rst_n  (rst_n),
      .reg_bus(reg_bus),
      .cfg    (cfg_bus),
      .coef_mu(coef_mu),
      .coef_ag(coef_ag),
      .stat   (stat),
      .bist   (bist_rf)
  );

  ulm_err_mgr u_err_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx             (ctx_bus),
      .cfg             (cfg_bus),
      .err_seq         (err_src[0]),
      .err_prx         (err_src[1]),
      .err_acc         (err_src[2]),
      .err_aux         (err_src[AUX_SRC]),
      .err_bkg         (err_src[BKG_SRC]),
      .err_mu          (err_src[3]),
      .err_ag          (err_src[4]),
      .err_fmt         (err_src[5]),
      .rcv_mu          (rcv_mu),
      .rcv_ag          (rcv_ag),
      .rcv_fmt         (rcv_fmt),
      .recovery_pending(recovery_pending),
      .map             (map_bus),
      .stat            (stat),
      .bist_prx        (bist_prx),
      .bist_acc        (bist_acc),
      .bist_aux        (bist_aux),
      .bist_fmt        (bist_fmt),
      .bist_rf         (bist_rf),
      .bist_ag         (bist_ag)
  );

  // UNIT RAMS UNDER SELF-TEST
  logic [PORT_HIT_W+PORT_TAG_W:0] prx_rdata[NUM_PORTS];
  logic [127:0] acc_rdata[NUM_BANKS];
  logic [SLOT_WORD_W-1:0] fmt_rdata[NUM_REC_SLOTS];
  logic [AUX_WORD_W-1:0] aux_rdata;
  logic [AUX_WORD_W-1:0] slot_aux_rdata[NUM_REC_SLOTS];
  logic [CLS_WORD_W-1:0] cls_rdata;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_prx
    ulm_sram_sp #(
        .WORDS(DELAY_DEPTH),
        .BITS (PORT_HIT_W + PORT_TAG_W + 1)
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ce       (1'b0),
        .we       (1'b0),
        .addr     ('0),
        .wdata    ('0),
        .rdata    (prx_rdata[i]),
        .bist     (bist_prx.cmd),
        .bist_fail(bist_prx.fail[i])
    );
  end

  for (genvar i = 0; i < NUM_BANKS; i++) begin : g_acc
    ulm_sram_sp #(
        .WORDS(HIST_WORDS),
        .BITS (128)
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ce       (1'b0),
        .we       (1'b0),
        .addr     ('0),
        .wdata    ('0),
        .rdata    (acc_rdata[i]),
        .bist     (bist_acc.cmd),
        .bist_fail(bist_acc.fail[i])
    );
  end

  for (genvar i = 0; i < NUM_REC_SLOTS; i++) begin : g_fmt
    ulm_sram_sp #(
        .WORDS(NUM_SLOTS),
        .BITS (SLOT_WORD_W)
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ce       (1'b0),
        .we       (1'b0),
        .addr     ('0),
        .wdata    ('0),
        .rdata    (fmt_rdata[i]),
        .bist     (bist_fmt.cmd),
        .bist_fail(bist_fmt.fail[i])
    );

    ulm_sram_sp #(
        .WORDS(NUM_SLOTS),
        .BITS (AUX_WORD_W)
    ) u_aux_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ce       (1'b0),
        .we       (1'b0),
        .addr     ('0),
        .wdata    ('0),
        .rdata    (slot_aux_rdata[i]),
        .bist     (bist_fmt.cmd),
        .bist_fail(bist_fmt.fail[NUM_REC_SLOTS+i])
    );
  end

  ulm_sram_sp #(
      .WORDS(NUM_SLOTS),
      .BITS (AUX_WORD_W)
  ) u_aux_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (1'b0),
      .we       (1'b0),
      .addr     ('0),
      .wdata    ('0),
      .rdata    (aux_rdata),
      .bist     (bist_aux.cmd),
      .bist_fail(bist_aux.fail[0])
  );

  ulm_sram_sp #(
      .WORDS(NUM_SLOTS),
      .BITS (CLS_WORD_W)
  ) u_cls_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (1'b0),
      .we       (1'b0),
      .addr     ('0),
      .wdata    ('0),
      .rdata    (cls_rdata),
      .bist     (bist_ag.cmd),
      .bist_fail(bist_ag.fail[0])
  );

  // EVENT DRIVERS
  // The error manager takes the auxiliary histogram and the background counters between the
  // accumulator and the mu unit.
  localparam int SOURCE_ORDER[NUM_SOURCES] = '{0, 1, 2, AUX_SRC, BKG_SRC, 3, 4, 5};

  logic       [NUM_SOURCES-1:0] drv_valid;
  ulm_event_t [NUM_SOURCES-1:0] drv_ev;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_src
    assign err_src[s].valid = drv_valid[s];
    assign err_src[s].ev    = drv_ev[s];
  end

  // RECOVERY DRIVERS
  int reinit_pulses = 0;
  bit model_pending = 0;  // a counted fault waits for its reinit

  always @(posedge clk) begin
    if (rst_n && rcv_mu.reinit) begin
      reinit_pulses++;
      model_pending = 0;
    end
    if (rst_n && ((rcv_mu.reinit !== rcv_ag.reinit) || (rcv_mu.reinit !== rcv_fmt.reinit))) begin
      errors++;
      $error("reinit differs between the units");
    end
  end

  // Raises a held fault and applies its event to the model.
  task automatic raise_fault(input int unit, input bit timeout, input logic [NTAG_W-1:0] tag);
    /*verilator no_inline_task*/
    ulm_event_t e;
    @(negedge clk);
    e = '{code: timeout ? EV_TIMEOUT : EV_ILLEGAL, tag: tag, a: 32'd0, b: 32'd0};
    if (unit == 0) begin
      rcv_mu.fault = 1'b1;
      rcv_mu.timeout = timeout;
      rcv_mu.tag = tag;
      e.a = 32'(UNIT_MU);
    end else if (unit == 1) begin
      rcv_ag.fault = 1'b1;
      rcv_ag.timeout = timeout;
      rcv_ag.tag = tag;
      e.a = 32'(UNIT_AG);
    end else begin
      rcv_fmt.fault = 1'b1;
      rcv_fmt.timeout = timeout;
      rcv_fmt.tag = tag;
      e.a = 32'(UNIT_FMT);
    end
    // a fault that rises while a recovery is pending is neither counted nor mapped
    if (!model_pending) begin
      model_count[e.code]++;
      model_apply(e);
      model_pending = 1;
    end
  endtask

  // One crossing of the given context; every unit drops its fault in the cycle after reinit.
  task automatic crossing(input bit restart, input bit run, input logic [BUNCH_W-1:0] bunch);
    /*verilator no_inline_task*/
    @(negedge clk);
    ctx_bus.xing = 1'b1;
    ctx_bus.ctx.restart = restart;
    ctx_bus.ctx.run = run;
    ctx_bus.ctx.bunch = bunch;
    @(negedge clk);
    ctx_bus.xing = 1'b0;
    if (rcv_mu.reinit) begin
      rcv_mu.fault  = 1'b0;
      rcv_ag.fault  = 1'b0;
      rcv_fmt.fault = 1'b0;
    end
    repeat (3) @(negedge clk);
  endtask

  // CHECK TASKS
  task automatic check(input bit ok, input string what);
    /*verilator no_inline_task*/
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] want, input string what);
    /*verilator no_inline_task*/
    if (got !== want) begin
      errors++;
      $error("%s: got %08h, expected %08h", what, got, want);
    end
  endtask

  // REGISTER BUS
  task automatic bus_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    /*verilator no_inline_task*/
    @(negedge clk);
    reg_bus.wr    = 1'b1;
    reg_bus.addr  = addr;
    reg_bus.wdata = data;
    @(negedge clk);
    reg_bus.wr = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic bus_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    int waited;
    @(negedge clk);
    reg_bus.rd   = 1'b1;
    reg_bus.addr = addr;
    @(negedge clk);
    reg_bus.rd = 1'b0;
    waited = 1;
    while (!reg_bus.rvalid && waited <= 8) begin
      @(negedge clk);
      waited++;
    end
    check(reg_bus.rvalid === 1'b1, $sformatf("read of %03h not answered within 8 cycles", addr));
    data = reg_bus.rdata;
  endtask

  task automatic expect_read(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] want,
                             input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    bus_read(addr, data);
    check_eq(data, want, $sformatf("%s (address %03h)", what, addr));
  endtask

  // REGISTER FILE COUNTERS
  int rf_expect[NUM_RF_COUNT];

  task automatic check_rf_counts(input string when);
    /*verilator no_inline_task*/
    for (int i = 0; i < NUM_RF_COUNT; i++) begin
      expect_read(REG_RF_COUNT + REG_ADDR_W'(i), rf_expect[i], $sformatf(
                  "rf counter %0d %s", i, when));
    end
  endtask

  // CONFIGURATION SHADOW
  typedef struct {
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_desc_t;

  reg_desc_t config_regs[$];
  logic [31:0] shadow[logic [REG_ADDR_W-1:0]];

  function automatic logic [31:0] gmask_reset(input int word);
    logic [15:0] low;
    logic [15:0] high;
    low  = 16'h000F << (4 * ((2 * word) % 4));
    high = 16'h000F << (4 * ((2 * word + 1) % 4));
    return {high, low};
  endfunction

  task automatic build_config_table();
    /*verilator no_inline_task*/
    config_regs.push_back('{REG_ORBIT_LEN, 32'h0000_1FFF, 32'(NUM_SLOTS)});
    config_regs.push_back('{REG_BC_OFFSET, 32'h0000_0FFF, 32'h0});
    config_regs.push_back('{REG_NIBBLE_SIZE, 32'h0000_000F, 32'd8});
    config_regs.push_back('{REG_AFTERGLOW_K, 32'h0000_00FF, 32'h0});
    config_regs.push_back('{REG_STRAY, 32'h003F_0FFF, 32'h0});
    config_regs.push_back('{REG_GROUP_ENABLE, 32'hFFFF_FFFF, 32'hFFFF_FFFF});
    config_regs.push_back('{REG_RECORD_SECTIONS, 32'h0000_0003, 32'h0});
    config_regs.push_back('{REG_LE_SCAN_PORTS, 32'h0000_00FF, 32'h0000_00FF});
    config_regs.push_back('{REG_PORT_DELAY0, 32'h3F3F_3F3F, 32'h0});
    config_regs.push_back('{REG_PORT_DELAY1, 32'h3F3F_3F3F, 32'h0});
    config_regs.push_back('{REG_LE_WINDOW0, 32'h3F3F_3F3F, 32'h3838_3838});
    config_regs.push_back('{REG_LE_WINDOW1, 32'h3F3F_3F3F, 32'h3838_3838});
    config_regs.push_back('{REG_COINC_PAIR0, 32'h1F1F_1F1F, 32'h0});
    config_regs.push_back('{REG_COINC_PAIR1, 32'h1F1F_1F1F, 32'h0});
    config_regs.push_back('{REG_OOT_WINDOW0, 32'h3F3F_3F3F, 32'h0707_0707});
    config_regs.push_back('{REG_OOT_WINDOW1, 32'h3F3F_3F3F, 32'h0707_0707});
    config_regs.push_back('{REG_SCAN_CONTROL, 32'h0000_0001, 32'h0});
    config_regs.push_back('{REG_TEMPLATE_SELECT0, 32'hFFFF_FFFF, 32'h0});
    config_regs.push_back('{REG_TEMPLATE_SELECT1, 32'hFFFF_FFFF, 32'h0});
    for (int i = 0; i < 4; i++) begin
      config_regs.push_back('{REG_CHAN_MASK + REG_ADDR_W'(i), 32'hFFFF_FFFF, 32'hFFFF_FFFF});
    end
    for (int i = 0; i < 16; i++) begin
      config_regs.push_back('{REG_GROUP_MASK + REG_ADDR_W'(i), 32'hFFFF_FFFF, gmask_reset(i)});
    end
    foreach (config_regs[i]) shadow[config_regs[i].addr] = config_regs[i].reset;
  endtask

  // expected configuration record, built from the register layout
  function automatic ulm_cfg_t expected_cfg();
    ulm_cfg_t c;
    logic [31:0] word;
    c                 = '0;
    c.orbit_len       = shadow[REG_ORBIT_LEN][12:0];
    c.bc_offset       = shadow[REG_BC_OFFSET][11:0];
    c.nibble_size     = shadow[REG_NIBBLE_SIZE][3:0];
    c.afterglow_k     = shadow[REG_AFTERGLOW_K][7:0];
    c.stray_min_clean = shadow[REG_STRAY][21:16];
    c.stray_strikes   = shadow[REG_STRAY][11:8];
    c.stray_frac      = shadow[REG_STRAY][7:0];
    c.group_enable    = shadow[REG_GROUP_ENABLE];
    c.sec_aux         = shadow[REG_RECORD_SECTIONS][0];
    c.sec_bkg         = shadow[REG_RECORD_SECTIONS][1];
    c.le_scan_ports   = shadow[REG_LE_SCAN_PORTS][7:0];
    c.scan_mode       = shadow[REG_SCAN_CONTROL][0];
    for (int p = 0; p < NUM_PORTS; p++) begin
      word            = shadow[REG_PORT_DELAY0+REG_ADDR_W'(p/4)];
      c.port_delay[p] = word[8*(p%4)+:6];
      word            = shadow[REG_LE_WINDOW0+REG_ADDR_W'(p/4)];
      c.le_first[p]   = word[8*(p%4)+:3];
      c.le_last[p]    = word[8*(p%4)+3+:3];
      word            = shadow[REG_OOT_WINDOW0+REG_ADDR_W'(p/4)];
      c.oot_first[p]  = word[8*(p%4)+:3];
      c.oot_last[p]   = word[8*(p%4)+3+:3];
      word            = shadow[REG_CHAN_MASK+REG_ADDR_W'(p/2)];
      c.chan_mask[p]  = word[16*(p%2)+:16];
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      word              = shadow[REG_GROUP_MASK+REG_ADDR_W'(g/2)];
      c.group_mask[g]   = word[16*(g%2)+:16];
      word              = shadow[REG_TEMPLATE_SELECT0+REG_ADDR_W'(g/16)];
      c.template_sel[g] = word[2*(g%16)+:2];
    end
    for (int j = 0; j < NUM_COINC; j++) begin
      word         = shadow[REG_COINC_PAIR0+REG_ADDR_W'(j/2)];
      c.coinc_a[j] = word[16*(j%2)+:5];
      c.coinc_b[j] = word[16*(j%2)+8+:5];
    end
    return c;
  endfunction

  task automatic check_config(input string when);
    /*verilator no_inline_task*/
    foreach (config_regs[i]) begin
      expect_read(config_regs[i].addr, shadow[config_regs[i].addr], $sformatf("config %s", when));
    end
    check(cfg_bus.cfg === expected_cfg(), $sformatf("voted configuration record %s", when));
  endtask

  function automatic logic [31:0] legal_value(input logic [REG_ADDR_W-1:0] addr);
    logic [31:0] value;
    value = $urandom;
    if (addr == REG_NIBBLE_SIZE) value = 32'(NSIZE_MIN + $urandom_range(0, NSIZE_MAX - NSIZE_MIN));
    if (addr == REG_AFTERGLOW_K) value = 32'($urandom_range(0, K_MAX));
    return value;
  endfunction

  // COEFFICIENT SHADOW
  logic [31:0] coef_shadow[COEF_WORDS];
  int client_wait_max = 0;  // cycles from a client request to its acknowledge

  function automatic logic [REG_ADDR_W-1:0] coef_reg_addr(input int word);
    if (word < COEF_FILL_BASE) return REG_COEF_H + REG_ADDR_W'(word);
    if (word < COEF_TPL_BASE) return REG_COEF_FILL + REG_ADDR_W'(word - COEF_FILL_BASE);
    return REG_COEF_HT1 + REG_ADDR_W'(word - COEF_TPL_BASE);
  endfunction

  function automatic logic [REG_ADDR_W-1:0] template_reg_addr(input int t, input int i);
    if (t == 0) return REG_COEF_H + REG_ADDR_W'(i);
    return REG_COEF_HT1 + REG_ADDR_W'(H_WORDS * (t - 1) + i);
  endfunction

  function automatic int template_word(input int t, input int i);
    return int'(coef_h_addr(TPL_W'(t), 6'(i)));
  endfunction

  task automatic check_copies(input string when);
    /*verilator no_inline_task*/
    int bad;
    bad = 0;
    for (int w = 0; w < COEF_WORDS; w++) begin
      for (int c = 0; c < 3; c++) begin
        if (coef_peek(c, w) !== coef_shadow[w]) begin
          if (bad < 4) $display("word %0d copy %0d: %08h, expected %08h", w, c, coef_peek(c, w),
                                coef_shadow[w]);
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf("%0d coefficient copy words differ from the writes %s", bad, when));
  endtask

  // The copies are two rows of 256-word macros at either slot count.
  localparam int COEF_ROW_WORDS = 256;

  function automatic logic [31:0] coef_peek(input int copy, input int word);
    logic [7:0] a;
    a = 8'(word % COEF_ROW_WORDS);
    case (2 * copy + word / COEF_ROW_WORDS)
      0: return u_regfile.u_coef.g_copy[0].u_ram.g_macro.g_row[0].g_col[0].g_k0.u_macro.u_core.peek(a);
      1: return u_regfile.u_coef.g_copy[0].u_ram.g_macro.g_row[1].g_col[0].g_k0.u_macro.u_core.peek(a);
      2: return u_regfile.u_coef.g_copy[1].u_ram.g_macro.g_row[0].g_col[0].g_k0.u_macro.u_core.peek(a);
      3: return u_regfile.u_coef.g_copy[1].u_ram.g_macro.g_row[1].g_col[0].g_k0.u_macro.u_core.peek(a);
      4: return u_regfile.u_coef.g_copy[2].u_ram.g_macro.g_row[0].g_col[0].g_k0.u_macro.u_core.peek(a);
      default:
      return u_regfile.u_coef.g_copy[2].u_ram.g_macro.g_row[1].g_col[0].g_k0.u_macro.u_core.peek(a);
    endcase
  endfunction

  task automatic coef_flip(input int copy, input int word, input int bit_idx);
    /*verilator no_inline_task*/
    logic [7:0] a;
    logic [4:0] b;
    a = 8'(word % COEF_ROW_WORDS);
    b = 5'(bit_idx);
    case (2 * copy + word / COEF_ROW_WORDS)
      0: u_regfile.u_coef.g_copy[0].u_ram.g_macro.g_row[0].g_col[0].g_k0.u_macro.u_core.flip(a, b);
      1: u_regfile.u_coef.g_copy[0].u_ram.g_macro.g_row[1].g_col[0].g_k0.u_macro.u_core.flip(a, b);
      2: u_regfile.u_coef.g_copy[1].u_ram.g_macro.g_row[0].g_col[0].g_k0.u_macro.u_core.flip(a, b);
      3: u_regfile.u_coef.g_copy[1].u_ram.g_macro.g_row[1].g_col[0].g_k0.u_macro.u_core.flip(a, b);
      4: u_regfile.u_coef.g_copy[2].u_ram.g_macro.g_row[0].g_col[0].g_k0.u_macro.u_core.flip(a, b);
      default: u_regfile.u_coef.g_copy[2].u_ram.g_macro.g_row[1].g_col[0].g_k0.u_macro.u_core.flip(a, b);
    endcase
  endtask

  task automatic coef_client_read(input bit use_ag, input int word, output logic [31:0] data,
                                  output logic disagree);
    /*verilator no_inline_task*/
    int waited;
    @(negedge clk);
    if (use_ag) begin
      coef_ag.req  = 1'b1;
      coef_ag.addr = COEF_ADDR_W'(word);
    end else begin
      coef_mu.req  = 1'b1;
      coef_mu.addr = COEF_ADDR_W'(word);
    end
    waited = 0;
    while (!(use_ag ? coef_ag.ack : coef_mu.ack) && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 20, "coefficient client not acknowledged");
    if (waited > client_wait_max) client_wait_max = waited;
    data     = use_ag ? coef_ag.rdata : coef_mu.rdata;
    disagree = use_ag ? coef_ag.disagree : coef_mu.disagree;
    @(negedge clk);
    if (use_ag) coef_ag.req = 1'b0;
    else coef_mu.req = 1'b0;
  endtask

  task automatic coef_client_burst(input bit use_ag, input int count);
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic disagree;
    int word;
    for (int i = 0; i < count; i++) begin
      word = $urandom_range(0, COEF_WORDS - 1);
      coef_client_read(use_ag, word, data, disagree);
      check_eq(data, coef_shadow[word], $sformatf("client %0d word %0d", use_ag, word));
      check(!disagree, "client saw a disagreement on a clean store");
    end
  endtask

  // ERROR MAP MODEL
  ulm_map_t model_map  [ NUM_MAPS];
  int       model_count[NUM_CODES];

  function automatic logic [15:0] sat16(input logic [15:0] v);
    return (v == 16'hFFFF) ? v : v + 16'd1;
  endfunction

  function automatic logic [7:0] sat8(input logic [7:0] v);
    return (v == 8'hFF) ? v : v + 8'd1;
  endfunction

  // field rules, applied one event at a time
  // map position word of an event position {port[14:12], bunch[11:0]}
  function automatic logic [31:0] place(input logic [31:0] a);
    return {1'b1, 15'd0, a[14:12], 1'b0, a[11:0]};
  endfunction

  // lowest bunch first, then lowest port
  function automatic bit lower(input logic [31:0] a, input logic [31:0] word);
    return {a[11:0], a[14:12]} < {word[11:0], word[15:13]};
  endfunction

  task automatic model_apply(input ulm_event_t e);
    /*verilator no_inline_task*/
    ulm_map_t m;
    m = model_map[e.tag];
    case (e.code)
      EV_PORT_PARITY: m.w7.port_flags |= e.a[7:0];
      EV_PORT_TAG: begin
        m.w7.port_flags |= e.a[7:0];
        m.w7.port_tag_flags |= e.a[7:0];
      end
      EV_BCR_EARLY, EV_BCR_LATE, EV_BCR_MISSING, EV_BCR_JUMP, EV_STROBE: begin
        if (e.code == EV_BCR_EARLY) m.w7.bcr_early = 1'b1;
        if (e.code == EV_BCR_LATE) m.w7.bcr_late = 1'b1;
        if (e.code == EV_BCR_MISSING) m.w7.bcr_missing = 1'b1;
        if (e.code == EV_BCR_JUMP || e.code == EV_STROBE) begin
          if (!m.w7.bcr_jump && !m.w7.strobe) m.jump_pos = e.b;
          m.w7.all_invalid = 1'b1;
        end
        if (e.code == EV_BCR_JUMP) m.w7.bcr_jump = 1'b1;
        if (e.code == EV_STROBE) m.w7.strobe = 1'b1;
        else if (e.code != EV_BCR_JUMP) m.w7.bcr_count = sat8(m.w7.bcr_count);
      end
      EV_HIST_SBE: m.hist_sbe = sat16(m.hist_sbe);
      EV_HIST_DBE: begin
        m.hist_dbe = sat16(m.hist_dbe);
        if (!m.hist_first[31] || lower(e.a, m.hist_first)) m.hist_first = place(e.a);
      end
      EV_EXCLUDED: begin
        m.excluded = sat16(m.excluded);
        if (!m.excl_first[31] || lower(e.a, m.excl_first)) m.excl_first = place(e.a);
      end
      EV_SATURATED: m.saturated = sat16(m.saturated);
      EV_SLOT_SBE: m.slot_sbe = sat16(m.slot_sbe);
      EV_SLOT_DBE: begin
        m.slot_dbe = sat16(m.slot_dbe);
        if (!m.w14.first_slot_dbe_valid || e.a[11:0] < m.w14.first_slot_dbe_bunch) begin
          m.w14.first_slot_dbe_valid = 1'b1;
          m.w14.first_slot_dbe_bunch = e.a[11:0];
        end
      end
      EV_COEF_LOAD: m.w14.coef_events = sat8(m.w14.coef_events);
      EV_AUX_SBE: m.aux_sbe = sat16(m.aux_sbe);
      EV_AUX_DBE: begin
        m.aux_dbe = sat16(m.aux_dbe);
        if (!m.aux_first[31] || e.a[11:0] < m.aux_first[11:0])
          m.aux_first = {1'b1, 19'd0, e.a[11:0]};
      end
      EV_TIMEOUT, EV_ILLEGAL: m.w7.timeout = 1'b1;
      EV_SCAN_OPEN: m.scan = {e.a[31], e.a[30] || m.scan.uncertain, e.a[29:0]};
      EV_STEP_UNCERTAIN: m.scan.uncertain = 1'b1;
      EV_PARITY: begin
        m.w7.parity = 1'b1;
        if (e.a[31:28] == UNIT_AG) m.w14.ag_parity = 1'b1;
      end
      default: ;
    endcase
    model_map[e.tag] = m;
  endtask

  // set one cycle of events and apply them to the model: openings first, then source order
  task automatic apply_events(input logic [NUM_SOURCES-1:0] valid,
                              input ulm_event_t evs[NUM_SOURCES], input bit soft_reset);
    /*verilator no_inline_task*/
    int s;
    drv_valid = valid;
    for (int i = 0; i < NUM_SOURCES; i++) drv_ev[i] = evs[i];
    ctx_bus.soft_reset = soft_reset;
    if (soft_reset) begin
      for (int t = 0; t < NUM_MAPS; t++) model_map[t] = '0;
    end
    for (int i = 0; i < NUM_SOURCES; i++) begin
      s = SOURCE_ORDER[i];
      if (valid[s]) begin
        model_count[evs[s].code]++;
        if (evs[s].code == EV_NIB_OPEN) begin
          model_map[evs[s].tag]             = '0;
          model_map[evs[s].tag].nibble      = evs[s].a;
          model_map[evs[s].tag].first_orbit = evs[s].b;
        end
      end
    end
    for (int i = 0; i < NUM_SOURCES; i++) begin
      s = SOURCE_ORDER[i];
      if (valid[s] && evs[s].code != EV_NIB_OPEN) model_apply(evs[s]);
    end
  endtask

  task automatic drive_events(input logic [NUM_SOURCES-1:0] valid,
                              input ulm_event_t evs[NUM_SOURCES], input bit soft_reset);
    /*verilator no_inline_task*/
    @(negedge clk);
    apply_events(valid, evs, soft_reset);
  endtask

  task automatic random_cycle(input bit allow_soft_reset);
    /*verilator no_inline_task*/
    logic [NUM_SOURCES-1:0] valid;
    ulm_event_t evs[NUM_SOURCES];
    for (int s = 0; s < NUM_SOURCES; s++) begin
      valid[s] = ($urandom_range(0, 99) < 60);
      evs[s]   = random_event(s == 0);
    end
    apply_events(valid, evs, allow_soft_reset && ($urandom_range(0, 199) == 0));
  endtask

  task automatic idle_events();
    /*verilator no_inline_task*/
    @(negedge clk);
    drv_valid          = '0;
    ctx_bus.soft_reset = 1'b0;
  endtask

  function automatic ulm_event_t random_event(input bit allow_open);
    ulm_event_t e;
    int code;
    int pick;
    code = allow_open ? $urandom_range(1, NUM_CODES - 1) : $urandom_range(2, NUM_CODES - 1);
    // only the sequencer raises the scan word
    if (!allow_open && (code == int'(EV_SCAN_OPEN))) code = int'(EV_STEP_UNCERTAIN);
    e.code = ulm_ev_e'(code);
    e.tag  = NTAG_W'($urandom);
    e.a    = $urandom;
    e.b    = $urandom;

    // crowd half of the events onto the position codes and a few positions, so that sources tie
    // and cross in one cycle
    pick = $urandom_range(0, 4);
    if ($urandom_range(0, 1) == 0) begin
      case (pick)
        0: e.code = EV_HIST_DBE;
        1: e.code = EV_EXCLUDED;
        2: e.code = EV_SLOT_DBE;
        3: e.code = EV_AUX_DBE;
        default: e.code = $urandom_range(0, 1) ? EV_BCR_JUMP : EV_STROBE;
      endcase
      e.a[14:0] = {3'($urandom_range(0, 2)), 12'($urandom_range(0, 3))};
    end
    return e;
  endfunction

  // Events of the request cycle belong to the handed-over map, later ones to the cleared entry.
  task automatic take_map(input logic [NTAG_W-1:0] tag, input string what, input bit busy = 1'b0);
    /*verilator no_inline_task*/
    ulm_map_t want;
    @(negedge clk);
    map_bus.req = 1'b1;
    map_bus.tag = tag;
    if (busy) random_cycle(1'b1);
    want = model_map[tag];
    model_map[tag] = '0;
    @(negedge clk);
    map_bus.req = 1'b0;
    if (busy) random_cycle(1'b0);
    check(!map_bus.ack, "map acknowledged after one cycle");
    @(negedge clk);
    if (busy) random_cycle(1'b0);
    check(map_bus.ack === 1'b1, "map not acknowledged two cycles after the request");
    if (map_bus.map !== want) begin
      errors++;
      $error("%s: map of tag %0d differs\n got  %p\n want %p", what, tag, map_bus.map, want);
    end
  endtask

  task automatic check_em_counts(input string when);
    /*verilator no_inline_task*/
    for (int k = 0; k < 64; k++) begin
      expect_read(REG_EM_COUNT + REG_ADDR_W'(k), (k < NUM_CODES) ? model_count[k] : 0, $sformatf(
                  "event counter %0d %s", k, when));
    end
  endtask

  // SELF-TEST TASKS
  task automatic wait_selftest_done();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      repeat (200) @(negedge clk);
      bus_read(REG_STATUS, status);
      polls++;
    end while (!status[4] && polls < 500);
    check(status[4] && !status[3], "self-test did not finish");
  endtask

  task automatic check_rams_zero(input string when);
    /*verilator no_inline_task*/
    int bad;
    bad = 0;
    for (int a = 0; a < DELAY_DEPTH; a++) begin
      if (g_prx[0].u_ram.g_macro.g_row[0].g_col[0].g_k3.u_macro.u_core.peek(a) !== '0) bad++;
      if (g_prx[7].u_ram.g_macro.g_row[0].g_col[0].g_k3.u_macro.u_core.peek(a) !== '0) bad++;
    end
    for (int a = 0; a < 256; a++) begin
      if (g_acc[0].u_ram.g_macro.g_row[0].g_col[0].g_k2.u_macro.u_core.peek(a) !== '0) bad++;
      if (g_acc[2].u_ram.g_macro.g_row[1].g_col[0].g_k2.u_macro.u_core.peek(a) !== '0) bad++;
      if (g_acc[2].u_ram.g_macro.g_row[0].g_col[0].g_k2.u_macro.u_core.peek(a) !== '0) bad++;
      if (g_fmt[1].u_ram.g_macro.g_row[0].g_col[0].g_k1.u_macro.u_core.peek(a) !== '0) bad++;
      if (u_aux_ram.g_macro.g_row[0].g_col[0].g_k4.u_macro.u_core.peek(a) !== '0) bad++;
      if (g_fmt[0].u_aux_ram.g_macro.g_row[0].g_col[0].g_k4.u_macro.u_core.peek(a) !== '0) bad++;
      if (g_fmt[1].u_aux_ram.g_macro.g_row[0].g_col[0].g_k4.u_macro.u_core.peek(a) !== '0) bad++;
    end
    for (int a = 0; a < NUM_SLOTS; a++) begin
      if (u_cls_ram.g_macro.g_row[0].g_col[0].g_k2.u_macro.u_core.peek(8'(a)) !== '0) bad++;
    end
    for (int a = 0; a < COEF_WORDS; a++) begin
      for (int c = 0; c < 3; c++) begin
        if (coef_peek(c, a) !== '0) bad++;
      end
    end
    check(bad == 0, $sformatf("%0d RAM words not zero %s", bad, when));
  endtask

  // CLEAR AFTER RESET
  localparam int CLEAR_BOUND = COEF_WORDS + 16;

  int reset_cycle;

  always @(posedge clk) if (!rst_n) reset_cycle <= cycles;

  task automatic wait_clear_done(input string when);
    /*verilator no_inline_task*/
    int took;
    while (u_regfile.u_coef.clearing === 1'b1 && cycles - reset_cycle <= CLEAR_BOUND + 2) begin
      @(negedge clk);
    end
    took = cycles - reset_cycle - 1;
    $display("coefficient clear %s: %0d cycles", when, took);
    check(u_regfile.u_coef.clearing === 1'b0, $sformatf("coefficient clear not ended %s", when));
    check(took <= CLEAR_BOUND, $sformatf("coefficient clear %s took %0d cycles", when, took));
    check(took == COEF_WORDS, $sformatf("coefficient clear %s took %0d cycles, not one per word", when,
                                        took));
  endtask

  task automatic check_coef_cleared(input string when);
    /*verilator no_inline_task*/
    int bad;
    bad = 0;
    for (int a = 0; a < COEF_WORDS; a++) begin
      for (int c = 0; c < 3; c++) begin
        if (coef_peek(c, a) !== '0) bad++;
      end
    end
    check(bad == 0, $sformatf("%0d coefficient copy words not cleared %s", bad, when));
  endtask

  // STIMULUS
  initial begin
    logic [31:0] data;
    logic [31:0] value;
    logic disagree;
    logic [12:0] len_before;
    int word;
    int index;
    int flipped[$];
    logic [31:0] hot_history[4][$];
    ulm_event_t evs[NUM_SOURCES];
    logic [NUM_SOURCES-1:0] valid;
    ulm_map_t held_map;

    reg_bus.wr          = 1'b0;
    reg_bus.rd          = 1'b0;
    reg_bus.addr        = '0;
    reg_bus.wdata       = '0;
    reg_bus.err_opcode  = 1'b0;
    reg_bus.err_parity  = 1'b0;
    reg_bus.err_release = 1'b0;
    reg_bus.err_guard   = 1'b0;
    reg_bus.err_busy    = 1'b0;
    reg_bus.step_seen   = 1'b0;
    stat.seq_scan       = '0;
    stat.seq_step_outside = 1'b0;
    stat.seq_idle       = 1'b1;
    stat.seq_locked     = 1'b1;
    stat.seq_run        = 1'b0;
    stat.acc_idle       = 1'b1;
    stat.aux_idle       = 1'b1;
    stat.bkg_idle       = 1'b1;
    stat.mu_idle        = 1'b1;
    stat.ag_idle        = 1'b1;
    stat.ag_reload      = 1'b0;
    stat.fmt_idle       = 1'b1;
    stat.fmt_slot_state = 4'b0000;
    ctx_bus.phase       = '0;
    ctx_bus.xing        = 1'b0;
    ctx_bus.ctx         = '0;
    ctx_bus.soft_reset  = 1'b0;
    rcv_mu.fault        = 1'b0;
    rcv_mu.timeout      = 1'b0;
    rcv_mu.tag          = '0;
    rcv_ag.fault        = 1'b0;
    rcv_ag.timeout      = 1'b0;
    rcv_ag.tag          = '0;
    rcv_fmt.fault       = 1'b0;
    rcv_fmt.timeout     = 1'b0;
    rcv_fmt.tag         = '0;
    map_bus.req         = 1'b0;
    map_bus.tag         = '0;
    map_bus.held        = '0;
    coef_mu.req         = 1'b0;
    coef_mu.addr        = '0;
    coef_ag.req         = 1'b0;
    coef_ag.addr        = '0;
    drv_valid           = '0;
    drv_ev              = '0;
    foreach (rf_expect[i]) rf_expect[i] = 0;
    foreach (model_count[i]) model_count[i] = 0;
    foreach (model_map[i]) model_map[i] = '0;
    build_config_table();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // ACCESS DURING THE CLEAR
    check(u_regfile.u_coef.clearing === 1'b1, "coefficient clear not running after reset");
    expect_read(REG_STATUS, 32'h0000_0024, "status during the coefficient clear");
    expect_read(REG_COEF_H + 10'd2, 32'h0, "coefficient read during the clear");
    bus_write(REG_NIBBLE_SIZE, 32'd9);
    bus_write(REG_COEF_GAIN + 10'd1, 32'h1234_5678);
    bus_write(REG_SELFTEST, 32'h1);
    bus_write(REG_CONTROL, 32'h1);
    rf_expect[RFC_WRITE_REFUSED] += 2;
    rf_expect[RFC_SELFTEST_REFUSED] += 1;
    rf_expect[RFC_RUN_REFUSED] += 1;
    check(!stat.em_selftest_busy, "self-test started during the coefficient clear");
    @(negedge clk);
    coef_mu.req  = 1'b1;
    coef_mu.addr = COEF_ADDR_W'(COEF_GAIN_BASE + 1);
    while (!coef_mu.ack && u_regfile.u_coef.clearing === 1'b1) begin
      @(negedge clk);
    end
    check(!coef_mu.ack, "client read acknowledged during the coefficient clear");
    wait_clear_done("after power-up");
    coef_client_read(1'b0, COEF_GAIN_BASE + 1, data, disagree);
    check_eq(data, 32'h0, "client read held over the coefficient clear");
    check(!disagree, "disagreement after the coefficient clear");
    check_coef_cleared("after power-up");
    foreach (coef_shadow[w]) coef_shadow[w] = '0;
    expect_read(REG_CONTROL, 32'h0, "run refused during the coefficient clear");
    check_rf_counts("after the coefficient clear");
    foreach (rf_expect[i]) rf_expect[i] = 0;
    bus_write(REG_CLEAR, 32'h1);

    // RESET VALUES
    expect_read(REG_ID, ID_VALUE, "identifier");
    expect_read(REG_CONTROL, 32'h0, "control after reset");
    expect_read(REG_STATUS, 32'h0000_0005, "status after reset");
    check_config("after reset");
    check_rf_counts("after reset");
    for (int w = 0; w < COEF_WORDS; w += 3) begin
      expect_read(coef_reg_addr(w), 32'h0, "coefficient word after reset");
    end
    for (int t = 1; t < NUM_TEMPLATES; t++) begin
      for (int i = 0; i < H_WORDS; i++) begin
        expect_read(template_reg_addr(t, i), 32'h0, $sformatf("template %0d word %0d after reset", t, i));
      end
    end
    coef_client_burst(1'b1, 20);

    // CONFIGURATION WRITE AND READ
    for (int round = 0; round < 3; round++) begin
      foreach (config_regs[i]) begin
        value = legal_value(config_regs[i].addr);
        bus_write(config_regs[i].addr, value);
        shadow[config_regs[i].addr] = value & config_regs[i].mask;
      end
      check_config($sformatf("after write round %0d", round));
    end

    // RANGE REFUSALS, with scan mode off whatever the rounds left
    bus_write(REG_SCAN_CONTROL, 32'h0);
    shadow[REG_SCAN_CONTROL] = 32'h0;
    bus_write(REG_NIBBLE_SIZE, 32'd10);
    shadow[REG_NIBBLE_SIZE] = 32'd10;
    bus_write(REG_NIBBLE_SIZE, 32'd7);
    bus_write(REG_NIBBLE_SIZE, 32'd13);
    bus_write(REG_AFTERGLOW_K, 32'd128);
    shadow[REG_AFTERGLOW_K] = 32'd128;
    bus_write(REG_AFTERGLOW_K, 32'd129);
    rf_expect[RFC_WRITE_REFUSED] += 3;
    check_config("after out-of-range writes");
    check_rf_counts("after out-of-range writes");

    // SCAN MODE AND SHORT NIBBLES
    bus_write(REG_SCAN_CONTROL, 32'h0);
    shadow[REG_SCAN_CONTROL] = 32'h0;
    bus_write(REG_NIBBLE_SIZE, 32'd4);
    bus_write(REG_NIBBLE_SIZE, 32'd7);
    bus_write(REG_NIBBLE_SIZE, 32'd3);
    rf_expect[RFC_WRITE_REFUSED] += 3;
    check_config("after short nibble sizes without scan mode");
    bus_write(REG_SCAN_CONTROL, 32'hFFFF_FFFF);
    shadow[REG_SCAN_CONTROL] = 32'h1;
    check(cfg_bus.cfg.scan_mode === 1'b1, "scan mode not in the configuration");
    bus_write(REG_NIBBLE_SIZE, 32'd4);
    shadow[REG_NIBBLE_SIZE] = 32'd4;
    check_config("after n = 4 in scan mode");
    bus_write(REG_NIBBLE_SIZE, 32'd3);
    bus_write(REG_NIBBLE_SIZE, 32'd0);
    bus_write(REG_NIBBLE_SIZE, 32'd13);
    rf_expect[RFC_WRITE_REFUSED] += 3;
    bus_write(REG_NIBBLE_SIZE, 32'd7);
    shadow[REG_NIBBLE_SIZE] = 32'd7;
    // bit 0 clear refused while n is below 8, whatever the other bits
    bus_write(REG_SCAN_CONTROL, 32'h0);
    bus_write(REG_SCAN_CONTROL, 32'hFFFF_FFFE);
    rf_expect[RFC_WRITE_REFUSED] += 2;
    check_config("after clearing scan mode with n = 7");
    check_rf_counts("after clearing scan mode with n = 7");
    bus_write(REG_SCAN_CONTROL, 32'h3);
    check_config("after setting scan mode again");
    bus_write(REG_NIBBLE_SIZE, 32'd8);
    shadow[REG_NIBBLE_SIZE] = 32'd8;
    bus_write(REG_SCAN_CONTROL, 32'h0);
    shadow[REG_SCAN_CONTROL] = 32'h0;
    bus_write(REG_NIBBLE_SIZE, 32'd7);
    rf_expect[RFC_WRITE_REFUSED] += 1;
    check_config("after leaving scan mode with n = 8");
    bus_write(REG_SCAN_CONTROL, 32'h1);
    shadow[REG_SCAN_CONTROL] = 32'h1;
    bus_write(REG_NIBBLE_SIZE, 32'd5);
    shadow[REG_NIBBLE_SIZE] = 32'd5;
    stat.mu_idle = 1'b0;
    bus_write(REG_SCAN_CONTROL, 32'h0);
    bus_write(REG_NIBBLE_SIZE, 32'd12);
    rf_expect[RFC_WRITE_REFUSED] += 2;
    stat.mu_idle = 1'b1;
    check_config("after scan writes outside idle");
    check_rf_counts("after scan writes outside idle");

    // one outvoted copy of the scan flag changes no refusal
    @(negedge clk);
    u_regfile.u_config.u_scan_control.g_copy[0].u_copy.state = 1'b0;
    #0.1;
    check(cfg_bus.cfg.scan_mode === 1'b1, "flipped scan flag copy not outvoted");
    @(negedge clk);
    check(u_regfile.u_config.u_scan_control.g_copy[0].u_copy.state === 1'b1,
          "flipped scan flag copy not repaired");
    rf_expect[RFC_CFG_VOTE] += 1;
    bus_write(REG_NIBBLE_SIZE, 32'd4);
    shadow[REG_NIBBLE_SIZE] = 32'd4;
    check_config("after a scan flag upset");
    check_rf_counts("after a scan flag upset");

    // SCAN STATUS
    stat.seq_scan = '{scan: 1'b1, uncertain: 1'b1, zero: '0, step: 16'hBEEF};
    expect_read(REG_SCAN_STATUS, 32'hC000_BEEF, "scan status");
    stat.seq_scan = '{scan: 1'b1, uncertain: 1'b0, zero: '0, step: 16'h0001};
    expect_read(REG_SCAN_STATUS, 32'h8000_0001, "scan status after a step");
    bus_write(REG_SCAN_STATUS, 32'hFFFF_FFFF);
    rf_expect[RFC_BAD_ADDR] += 1;
    expect_read(REG_SCAN_STATUS, 32'h8000_0001, "scan status after a write");
    stat.seq_scan = '0;
    expect_read(REG_SCAN_STATUS, 32'h0, "scan status cleared");

    // IGNORED STEPS: counted only with scan mode off
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      reg_bus.step_seen = 1'b1;
      @(negedge clk);
      reg_bus.step_seen = 1'b0;
    end
    check_rf_counts("after steps in scan mode");
    bus_write(REG_NIBBLE_SIZE, 32'd8);
    shadow[REG_NIBBLE_SIZE] = 32'd8;
    bus_write(REG_SCAN_CONTROL, 32'h0);
    shadow[REG_SCAN_CONTROL] = 32'h0;
    @(negedge clk);
    reg_bus.step_seen = 1'b1;
    repeat (2) @(negedge clk);
    reg_bus.step_seen = 1'b0;
    @(negedge clk);
    reg_bus.step_seen = 1'b1;
    @(negedge clk);
    reg_bus.step_seen = 1'b0;
    rf_expect[RFC_STEP_IGNORED] += 3;
    check_config("after scan mode tests");
    check_rf_counts("after steps with scan mode off");

    // STEPS ACTING OUTSIDE A RUN: counted in either mode, one per cycle of the pulse
    for (int i = 0; i < 2; i++) begin
      @(negedge clk);
      stat.seq_step_outside = 1'b1;
      @(negedge clk);
      stat.seq_step_outside = 1'b0;
    end
    rf_expect[RFC_STEP_IGNORED] += 2;
    check_rf_counts("after steps outside a run with scan mode off");
    bus_write(REG_SCAN_CONTROL, 32'h1);
    shadow[REG_SCAN_CONTROL] = 32'h1;
    @(negedge clk);
    stat.seq_step_outside = 1'b1;
    @(negedge clk);
    stat.seq_step_outside = 1'b0;
    reg_bus.step_seen = 1'b1;
    @(negedge clk);
    reg_bus.step_seen = 1'b0;
    stat.seq_step_outside = 1'b1;
    repeat (3) @(negedge clk);
    stat.seq_step_outside = 1'b0;
    rf_expect[RFC_STEP_IGNORED] += 4;
    check_rf_counts("after steps outside a run in scan mode");
    bus_write(REG_SCAN_CONTROL, 32'h0);
    shadow[REG_SCAN_CONTROL] = 32'h0;
    check_config("after steps outside a run");

    // REFUSAL OUTSIDE IDLE
    stat.mu_idle = 1'b0;
    expect_read(REG_STATUS, 32'h0000_0004, "status while busy");
    bus_write(REG_ORBIT_LEN, 32'd100);
    bus_write(REG_GROUP_MASK + 10'd3, 32'h1234_5678);
    bus_write(REG_COEF_H + 10'd5, 32'hDEAD_BEEF);
    bus_write(REG_SELFTEST, 32'h1);
    rf_expect[RFC_WRITE_REFUSED] += 3;
    rf_expect[RFC_SELFTEST_REFUSED] += 1;
    check(!stat.em_selftest_busy, "self-test started outside idle");
    stat.mu_idle = 1'b1;
    check_config("after refused writes");
    check_rf_counts("after refused writes");

    // REFUSAL WHILE THE AUXILIARY HISTOGRAM IS BUSY
    stat.aux_idle = 1'b0;
    expect_read(REG_STATUS, 32'h0000_0004, "status while the auxiliary histogram is busy");
    bus_write(REG_RECORD_SECTIONS, 32'h1 ^ shadow[REG_RECORD_SECTIONS]);
    bus_write(REG_LE_SCAN_PORTS, ~shadow[REG_LE_SCAN_PORTS]);
    bus_write(REG_COINC_PAIR1, ~shadow[REG_COINC_PAIR1]);
    bus_write(REG_OOT_WINDOW0, ~shadow[REG_OOT_WINDOW0]);
    bus_write(REG_SELFTEST, 32'h1);
    rf_expect[RFC_WRITE_REFUSED] += 4;
    rf_expect[RFC_SELFTEST_REFUSED] += 1;
    check(!stat.em_selftest_busy, "self-test started while the auxiliary histogram was busy");
    stat.aux_idle = 1'b1;
    check_config("after writes refused by the auxiliary histogram");
    check_rf_counts("after writes refused by the auxiliary histogram");

    // REFUSAL WHILE THE BACKGROUND COUNTERS ARE BUSY
    stat.bkg_idle = 1'b0;
    expect_read(REG_STATUS, 32'h0000_0004, "status while the background counters are busy");
    bus_write(REG_RECORD_SECTIONS, 32'h2 ^ shadow[REG_RECORD_SECTIONS]);
    bus_write(REG_OOT_WINDOW1, ~shadow[REG_OOT_WINDOW1]);
    bus_write(REG_GROUP_MASK + 10'd9, ~shadow[REG_GROUP_MASK+10'd9]);
    bus_write(REG_SELFTEST, 32'h1);
    rf_expect[RFC_WRITE_REFUSED] += 3;
    rf_expect[RFC_SELFTEST_REFUSED] += 1;
    check(!stat.em_selftest_busy, "self-test started while the background counters were busy");
    stat.bkg_idle = 1'b1;
    expect_read(REG_STATUS, 32'h0000_0005, "status with the background counters idle again");
    check_config("after writes refused by the background counters");
    check_rf_counts("after writes refused by the background counters");

    // FIELD LAYOUT OF THE AUXILIARY REGISTERS
    bus_write(REG_RECORD_SECTIONS, 32'hFFFF_FFFF);
    shadow[REG_RECORD_SECTIONS] = 32'h3;
    bus_write(REG_COINC_PAIR0, 32'hFFFF_FFFF);
    shadow[REG_COINC_PAIR0] = 32'h1F1F_1F1F;
    bus_write(REG_COINC_PAIR1, 32'h0A05_1F00);
    shadow[REG_COINC_PAIR1] = 32'h0A05_1F00;
    bus_write(REG_OOT_WINDOW1, 32'hC1C2_C3C4);
    shadow[REG_OOT_WINDOW1] = 32'h0102_0304;
    check_config("after the auxiliary field writes");
    check(cfg_bus.cfg.sec_aux === 1'b1, "sections bit 0 not in the configuration");
    check(cfg_bus.cfg.sec_bkg === 1'b1, "sections bit 1 not in the configuration");
    bus_write(REG_RECORD_SECTIONS, 32'h2);
    check(cfg_bus.cfg.sec_aux === 1'b0 && cfg_bus.cfg.sec_bkg === 1'b1, "sections bits 1:0 = 2'b10");
    expect_read(REG_RECORD_SECTIONS, 32'h2, "sections read back with bit 1 alone");
    bus_write(REG_RECORD_SECTIONS, 32'hFFFF_FFFD);
    check(cfg_bus.cfg.sec_aux === 1'b1 && cfg_bus.cfg.sec_bkg === 1'b0, "sections bits 1:0 = 2'b01");
    expect_read(REG_RECORD_SECTIONS, 32'h1, "sections read back with bit 0 alone");
    bus_write(REG_RECORD_SECTIONS, 32'h3);
    check(cfg_bus.cfg.coinc_a[2] === 5'd0 && cfg_bus.cfg.coinc_b[2] === 5'd31, "pair 2 fields");
    check(cfg_bus.cfg.coinc_a[3] === 5'd5 && cfg_bus.cfg.coinc_b[3] === 5'd10, "pair 3 fields");
    check(cfg_bus.cfg.oot_first[7] === 3'd1 && cfg_bus.cfg.oot_last[7] === 3'd0, "port 7 window");
    check(cfg_bus.cfg.oot_first[4] === 3'd4 && cfg_bus.cfg.oot_last[4] === 3'd0, "port 4 window");

    // RUN ENABLE
    bus_write(REG_ORBIT_LEN, 32'd79);
    shadow[REG_ORBIT_LEN] = 32'd79;
    bus_write(REG_CONTROL, 32'h1);
    rf_expect[RFC_RUN_REFUSED]++;
    expect_read(REG_CONTROL, 32'h0, "run refused below the shortest orbit");
    bus_write(REG_ORBIT_LEN, 32'(NUM_SLOTS + 1));
    shadow[REG_ORBIT_LEN] = 32'(NUM_SLOTS + 1);
    bus_write(REG_CONTROL, 32'h1);
    rf_expect[RFC_RUN_REFUSED]++;
    expect_read(REG_CONTROL, 32'h0, "run refused above the slot count");
    bus_write(REG_ORBIT_LEN, 32'd80);
    shadow[REG_ORBIT_LEN] = 32'd80;
    bus_write(REG_CONTROL, 32'h1);
    expect_read(REG_CONTROL, 32'h1, "run accepted");
    check(cfg_bus.ctrl.run_enable === 1'b1, "run enable not driven");
    bus_write(REG_ORBIT_LEN, 32'd200);
    bus_write(REG_SELFTEST, 32'h1);
    rf_expect[RFC_WRITE_REFUSED]++;
    rf_expect[RFC_SELFTEST_REFUSED]++;
    bus_write(REG_CONTROL, 32'h0);
    expect_read(REG_CONTROL, 32'h0, "run disabled");
    check_config("after run enable");
    check_rf_counts("after run enable");

    // UNMAPPED ADDRESSES AND COMMAND ERRORS
    expect_read(10'h3FF, 32'h0, "unmapped read");
    expect_read(10'h007, 32'h0, "unmapped read");
    expect_read(REG_COEF_FILL + 10'(FILL_WORDS), 32'h0, "read past the fill words");
    bus_write(10'h3F0, 32'h1);
    bus_write(REG_ID, 32'h1);
    rf_expect[RFC_BAD_ADDR] += 5;
    @(negedge clk);
    reg_bus.err_opcode = 1'b1;
    reg_bus.err_busy   = 1'b1;
    @(negedge clk);
    reg_bus.err_busy = 1'b0;
    @(negedge clk);
    reg_bus.err_opcode  = 1'b0;
    reg_bus.err_parity  = 1'b1;
    reg_bus.err_release = 1'b1;
    reg_bus.err_guard   = 1'b1;
    @(negedge clk);
    reg_bus.err_parity  = 1'b0;
    reg_bus.err_release = 1'b0;
    reg_bus.err_guard   = 1'b0;
    rf_expect[RFC_CMD_OPCODE] += 2;
    rf_expect[RFC_READ_BUSY] += 1;
    rf_expect[RFC_CMD_PARITY] += 1;
    rf_expect[RFC_CMD_RELEASE] += 1;
    rf_expect[RFC_CMD_GUARD] += 1;
    check_rf_counts("after bad addresses");
    bus_write(REG_CLEAR, 32'h1);
    foreach (rf_expect[i]) rf_expect[i] = 0;
    foreach (model_count[i]) model_count[i] = 0;
    check_rf_counts("after clear");

    // CONFIGURATION UPSET
    len_before = cfg_bus.cfg.orbit_len;
    @(negedge clk);
    u_regfile.u_config.u_orbit_len.g_copy[1].u_copy.state =
        u_regfile.u_config.u_orbit_len.g_copy[1].u_copy.state ^ 13'h0100;
    #0.1;
    check(cfg_bus.cfg.orbit_len === len_before, "flipped copy not outvoted");
    @(negedge clk);
    check(u_regfile.u_config.u_orbit_len.g_copy[1].u_copy.state === len_before,
          "flipped copy not repaired after one cycle");
    u_regfile.u_config.g_gmask_word[6].u_group_mask.g_copy[2].u_copy.state =
        u_regfile.u_config.g_gmask_word[6].u_group_mask.g_copy[2].u_copy.state ^ 32'h8000_0001;
    @(negedge clk);
    check(
        u_regfile.u_config.g_gmask_word[6].u_group_mask.g_copy[2].u_copy.state ===
          shadow[REG_GROUP_MASK + 10'd6],
        "flipped group mask copy not repaired");
    u_regfile.u_config.g_port_word[1].u_coinc_pair.g_copy[0].u_copy.state =
        u_regfile.u_config.g_port_word[1].u_coinc_pair.g_copy[0].u_copy.state ^ 20'h0_0201;
    #0.1;
    check(cfg_bus.cfg === expected_cfg(), "flipped pair copy not outvoted");
    @(negedge clk);
    u_regfile.u_config.u_record_sections.g_copy[2].u_copy.state =
        ~u_regfile.u_config.u_record_sections.g_copy[2].u_copy.state;
    u_regfile.u_config.g_port_word[0].u_oot_window.g_copy[1].u_copy.state =
        u_regfile.u_config.g_port_word[0].u_oot_window.g_copy[1].u_copy.state ^ 24'h80_0001;
    #0.1;
    check(cfg_bus.cfg === expected_cfg(), "flipped sections or window copy not outvoted");
    @(negedge clk);
    check(
        u_regfile.u_config.u_record_sections.g_copy[2].u_copy.state === shadow[REG_RECORD_SECTIONS][1:0],
        "flipped sections copy not repaired");
    u_regfile.u_config.u_le_scan_ports.g_copy[0].u_copy.state =
        u_regfile.u_config.u_le_scan_ports.g_copy[0].u_copy.state ^ 8'h10;
    @(negedge clk);
    check(
        u_regfile.u_config.u_le_scan_ports.g_copy[0].u_copy.state === shadow[REG_LE_SCAN_PORTS][7:0],
        "flipped scan port copy not repaired");
    rf_expect[RFC_CFG_VOTE] += 5;
    check_config("after configuration upsets");
    check_rf_counts("after configuration upsets");

    // COEFFICIENT STORE
    for (int w = 0; w < COEF_WORDS; w++) begin
      coef_shadow[w] = $urandom;
      bus_write(coef_reg_addr(w), coef_shadow[w]);
    end
    for (int w = 0; w < COEF_WORDS; w += 7) begin
      expect_read(coef_reg_addr(w), coef_shadow[w], "coefficient read back");
    end
    expect_read(REG_COEF_GAIN + 10'd15, coef_shadow[COEF_GAIN_BASE+15], "last gain word");
    repeat (4 * COEF_WORDS + 20) @(negedge clk);
    bus_write(REG_CLEAR, 32'h1);
    foreach (rf_expect[i]) rf_expect[i] = 0;
    foreach (model_count[i]) model_count[i] = 0;
    check_rf_counts("after the coefficient load");
    fork
      coef_client_burst(1'b0, 150);
      coef_client_burst(1'b1, 150);
      begin
        for (int i = 0; i < 10; i++) begin
          value = $urandom_range(0, COEF_WORDS - 1);
          expect_read(coef_reg_addr(value), coef_shadow[value], "coefficient read under load");
        end
      end
    join

    // COEFFICIENT UPSET, away from the scrubber's position
    wait (u_regfile.u_coef.scrub_addr == COEF_ADDR_W'(50));
    @(negedge clk);
    coef_flip(1, 10, 5);
    coef_client_read(1'b0, 10, data, disagree);
    check_eq(data, coef_shadow[10], "client read of a word with a flipped copy");
    check(disagree === 1'b1, "client read did not report the disagreement");
    repeat (4 * COEF_WORDS + 20) @(negedge clk);
    check(coef_peek(1, 10) === coef_shadow[10],
          "scrubber did not repair the flipped word");
    coef_client_read(1'b1, 10, data, disagree);
    check_eq(data, coef_shadow[10], "client read after scrubbing");
    check(disagree === 1'b0, "disagreement left after scrubbing");
    rf_expect[RFC_COEF_VOTE] += 1;
    check_rf_counts("after coefficient scrub");

    // TEMPLATE SELECTION FIELDS
    bus_write(REG_TEMPLATE_SELECT0, 32'hE4E4_E4E4);
    shadow[REG_TEMPLATE_SELECT0] = 32'hE4E4_E4E4;
    bus_write(REG_TEMPLATE_SELECT1, 32'h1B1B_1B1B);
    shadow[REG_TEMPLATE_SELECT1] = 32'h1B1B_1B1B;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      check(cfg_bus.cfg.template_sel[g] === TPL_W'((g < 16) ? g % 4 : 3 - g % 4),
            $sformatf("template of group %0d", g));
    end
    check_config("after the template selection");

    // TEMPLATE WORDS IN THE STORE
    check(template_word(0, 63) == H_WORDS - 1, "template 0 not at the bottom of the store");
    check(template_word(1, 0) == COEF_FILL_BASE + FILL_WORDS, "template 1 not above the fill words");
    check(template_word(3, 63) == COEF_WORDS - 1, "template 3 not at the top of the store");
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int i = 0; i < H_WORDS; i++) begin
        word = template_word(t, i);
        coef_shadow[word] = {8'(t), 8'(i), 16'($urandom)};
        bus_write(template_reg_addr(t, i), coef_shadow[word]);
      end
    end
    check_copies("after the template writes");
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int i = 0; i < H_WORDS; i++) begin
        word = template_word(t, i);
        expect_read(template_reg_addr(t, i), coef_shadow[word], $sformatf(
                    "template %0d word %0d read back", t, i));
        coef_client_read(i % 2 == 1, word, data, disagree);
        check_eq(data, coef_shadow[word], $sformatf("client read of template %0d word %0d", t, i));
        check(!disagree, "client saw a disagreement on a template word");
      end
    end
    check_rf_counts("after the template words");

    // TEMPLATE WRITES OUTSIDE IDLE: the selection and templates 1 to 3 are taken, the rest refused
    stat.mu_idle = 1'b0;
    stat.ag_idle = 1'b0;
    bus_write(REG_TEMPLATE_SELECT0, 32'h5555_AAAA);
    shadow[REG_TEMPLATE_SELECT0] = 32'h5555_AAAA;
    bus_write(REG_TEMPLATE_SELECT1, 32'hFFFF_0000);
    shadow[REG_TEMPLATE_SELECT1] = 32'hFFFF_0000;
    for (int t = 1; t < NUM_TEMPLATES; t++) begin
      word = template_word(t, 5 * t);
      coef_shadow[word] = ~coef_shadow[word];
      bus_write(template_reg_addr(t, 5 * t), coef_shadow[word]);
    end
    bus_write(REG_COEF_H + 10'd7, ~coef_shadow[7]);
    bus_write(REG_COEF_GAIN + 10'd2, ~coef_shadow[COEF_GAIN_BASE+2]);
    bus_write(REG_COEF_FILL + 10'd1, ~coef_shadow[COEF_FILL_BASE+1]);
    bus_write(REG_ORBIT_LEN, 32'd100);
    rf_expect[RFC_WRITE_REFUSED] += 4;
    check_config("after template writes outside idle");
    stat.mu_idle = 1'b1;
    stat.ag_idle = 1'b1;
    check_copies("after template writes outside idle");
    check_rf_counts("after template writes outside idle");

    // the same with run enable set
    bus_write(REG_CONTROL, 32'h1);
    expect_read(REG_CONTROL, 32'h1, "run accepted for template writes");
    bus_write(REG_TEMPLATE_SELECT1, 32'h0123_4567);
    shadow[REG_TEMPLATE_SELECT1] = 32'h0123_4567;
    word = template_word(2, 63);
    coef_shadow[word] = 32'h600D_F00D;
    bus_write(REG_COEF_HT2 + 10'd63, coef_shadow[word]);
    bus_write(REG_COEF_H + 10'd63, 32'hBAD0_0000);
    bus_write(REG_GROUP_ENABLE, 32'h0);
    rf_expect[RFC_WRITE_REFUSED] += 2;
    bus_write(REG_CONTROL, 32'h0);
    check_config("after template writes in a run");
    check_copies("after template writes in a run");
    check_rf_counts("after template writes in a run");

    // TEMPLATE WRITES DURING A RELOAD: refused and counted, the selection still taken
    stat.ag_idle   = 1'b0;
    stat.ag_reload = 1'b1;
    for (int t = 1; t < NUM_TEMPLATES; t++) begin
      bus_write(template_reg_addr(t, t), ~coef_shadow[template_word(t, t)]);
    end
    bus_write(REG_COEF_HT3 + 10'd63, 32'h0);
    bus_write(REG_COEF_H + 10'd1, ~coef_shadow[1]);
    rf_expect[RFC_WRITE_REFUSED] += 5;
    bus_write(REG_TEMPLATE_SELECT0, 32'hA5A5_5A5A);
    shadow[REG_TEMPLATE_SELECT0] = 32'hA5A5_5A5A;
    for (int t = 1; t < NUM_TEMPLATES; t++) begin
      expect_read(template_reg_addr(t, t), coef_shadow[template_word(t, t)],
                  "template word after a write during a reload");
    end
    check_config("after writes during a reload");
    check_copies("after writes during a reload");
    check_rf_counts("after writes during a reload");

    // a write in the cycle the reload ends is taken
    word = template_word(1, 33);
    coef_shadow[word] = 32'h1357_9BDF;
    fork
      bus_write(REG_COEF_HT1 + 10'd33, coef_shadow[word]);
      begin
        repeat (2) @(negedge clk);
        stat.ag_reload = 1'b0;
      end
    join
    // a write in the cycle the reload starts is refused, one in the cycle before it is taken
    fork
      bus_write(REG_COEF_HT3 + 10'd33, 32'hFFFF_0000);
      begin
        repeat (2) @(negedge clk);
        stat.ag_reload = 1'b1;
      end
    join
    stat.ag_reload = 1'b0;
    rf_expect[RFC_WRITE_REFUSED] += 1;
    word = template_word(2, 33);
    coef_shadow[word] = 32'h2468_ACE0;
    fork
      bus_write(REG_COEF_HT2 + 10'd33, coef_shadow[word]);
      begin
        repeat (3) @(negedge clk);
        stat.ag_reload = 1'b1;
      end
    join
    stat.ag_reload = 1'b0;
    stat.ag_idle   = 1'b1;
    check_copies("after writes at the edges of a reload");
    check_rf_counts("after writes at the edges of a reload");

    // CLIENT READS BESIDE TEMPLATE WRITES
    // The mu client reads the gains and four words of template 2 that the register bus keeps
    // rewriting, and the afterglow client reads templates 0, 1 and 3 in reload order. Every read
    // must return a whole written value within the bound. Flipped copies of words that no client
    // reads keep the scrubber writing back.
    bus_write(REG_CLEAR, 32'h1);
    foreach (rf_expect[i]) rf_expect[i] = 0;
    for (int i = 0; i < 4; i++) hot_history[i].push_back(coef_shadow[template_word(2, i)]);
    flipped.delete();
    for (int f = 0; f < FILL_WORDS; f++) flipped.push_back(COEF_FILL_BASE + f);
    for (int i = 40; i < 48; i++) flipped.push_back(template_word(2, i));
    foreach (flipped[f]) coef_flip(f % 3, flipped[f], f % 32);
    client_wait_max = 0;
    stat.mu_idle = 1'b0;
    stat.ag_idle = 1'b0;
    fork
      begin
        for (int round = 0; round < 20; round++) begin
          for (int i = 0; i < GAIN_WORDS; i++) begin
            coef_client_read(1'b0, COEF_GAIN_BASE + i, data, disagree);
            check_eq(data, coef_shadow[COEF_GAIN_BASE+i], "gain read beside template writes");
          end
          for (int i = 0; i < 4; i++) begin
            coef_client_read(1'b0, template_word(2, i), data, disagree);
            check(data inside {hot_history[i]}, $sformatf(
                  "template 2 word %0d read %08h, a value never written", i, data));
          end
        end
      end
      begin
        for (int round = 0; round < 3; round++) begin
          for (int t = 0; t < NUM_TEMPLATES; t++) begin
            if (t == 2) continue;
            for (int i = 0; i < H_WORDS; i++) begin
              coef_client_read(1'b1, template_word(t, i), data, disagree);
              check_eq(data, coef_shadow[template_word(t, i)], "template read beside template writes");
              check(!disagree, "disagreement on a template word beside template writes");
            end
          end
        end
      end
      begin
        for (int n = 0; n < 200; n++) begin
          index = $urandom_range(0, 3);
          value = $urandom;
          hot_history[index].push_back(value);
          coef_shadow[template_word(2, index)] = value;
          bus_write(REG_COEF_HT2 + REG_ADDR_W'(index), value);
        end
      end
    join
    stat.mu_idle = 1'b1;
    stat.ag_idle = 1'b1;
    $display("longest client wait beside template writes: %0d cycles", client_wait_max);
    check(client_wait_max <= 5, $sformatf("client read waited %0d cycles", client_wait_max));
    repeat (4 * COEF_WORDS + 20) @(negedge clk);
    check_copies("after client reads beside template writes");
    rf_expect[RFC_COEF_VOTE] += flipped.size();
    check_rf_counts("after client reads beside template writes");

    // SCRUBBER IN THE TEMPLATE WORDS, one in each macro row, written outside idle
    stat.mu_idle = 1'b0;
    word = template_word(1, 7);
    coef_shadow[word] = 32'hC0DE_0107;
    bus_write(REG_COEF_HT1 + 10'd7, coef_shadow[word]);
    word = template_word(3, 40);
    coef_shadow[word] = 32'hC0DE_0340;
    bus_write(REG_COEF_HT3 + 10'd40, coef_shadow[word]);
    stat.mu_idle = 1'b1;
    check(template_word(3, 40) >= COEF_ROW_WORDS, "template 3 word 40 not in the second row");
    wait (u_regfile.u_coef.scrub_addr == COEF_ADDR_W'(30));
    @(negedge clk);
    coef_flip(2, template_word(1, 7), 13);
    coef_flip(0, template_word(3, 40), 31);
    coef_client_read(1'b1, template_word(3, 40), data, disagree);
    check_eq(data, coef_shadow[template_word(3, 40)], "client read of a template word with a flipped copy");
    check(disagree === 1'b1, "client read of a template word did not report the disagreement");
    wait (u_regfile.u_coef.scrub_addr == COEF_ADDR_W'(template_word(3, 40) + 1));
    @(negedge clk);
    check(coef_peek(2, template_word(1, 7)) === coef_shadow[template_word(1, 7)],
          "template 1 word 7 not repaired");
    check(coef_peek(0, template_word(3, 40)) === coef_shadow[template_word(3, 40)],
          "template 3 word 40 not repaired");
    rf_expect[RFC_COEF_VOTE] += 2;
    check_copies("after scrubbing template words");
    check_rf_counts("after scrubbing template words");

    // ERROR MAPS: a nibble opens, then all six sources report in one cycle
    foreach (evs[s]) evs[s] = '0;
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd1234, b: 32'd5678};
    drive_events(6'b000001, evs, 1'b0);
    evs[0] = '{code: EV_BCR_JUMP, tag: 2'd1, a: 32'd0, b: 32'h0003_0123};
    evs[1] = '{code: EV_PORT_TAG, tag: 2'd1, a: 32'h0000_0024, b: 32'd17};
    evs[2] = '{code: EV_HIST_DBE, tag: 2'd1, a: 32'h0000_5042, b: 32'd0};
    evs[3] = '{code: EV_EXCLUDED, tag: 2'd1, a: 32'h0000_3011, b: 32'd0};
    evs[4] = '{code: EV_SLOT_DBE, tag: 2'd1, a: 32'h0000_0077, b: 32'd0};
    evs[5] = '{code: EV_COEF_LOAD, tag: 2'd1, a: 32'd3, b: 32'd0};
    drive_events(6'b111111, evs, 1'b0);
    evs[0] = '{code: EV_STROBE, tag: 2'd1, a: 32'd0, b: 32'h0004_0001};
    evs[1] = '{code: EV_PORT_PARITY, tag: 2'd1, a: 32'h0000_0081, b: 32'd17};
    evs[2] = '{code: EV_HIST_POISON, tag: 2'd1, a: 32'h0000_1001, b: 32'd0};
    evs[3] = '{code: EV_SATURATED, tag: 2'd1, a: 32'h0000_3011, b: 32'd0};
    evs[4] = '{code: EV_SLOT_SBE, tag: 2'd1, a: 32'h0000_0078, b: 32'd0};
    evs[5] = '{code: EV_TIMEOUT, tag: 2'd1, a: 32'd0, b: 32'd0};
    drive_events(6'b111111, evs, 1'b0);
    evs[0] = '{code: EV_BCR_LATE, tag: 2'd1, a: 32'd0, b: 32'd9};
    evs[1] = '{code: EV_PORT_PARITY, tag: 2'd3, a: 32'h0000_0002, b: 32'd17};
    evs[2] = '{code: EV_HIST_SBE, tag: 2'd1, a: 32'h0000_1001, b: 32'd0};
    evs[3] = '{code: EV_EXCLUDED, tag: 2'd1, a: 32'h0000_7FFF, b: 32'd0};
    evs[4] = '{code: EV_SLOT_DBE, tag: 2'd1, a: 32'h0000_0079, b: 32'd0};
    evs[5] = '{code: EV_COEF_LOAD, tag: 2'd1, a: 32'd3, b: 32'd0};
    drive_events(6'b111111, evs, 1'b0);
    idle_events();
    check(model_map[1].w7.all_invalid && model_map[1].hist_dbe == 16'd1, "map model sanity");
    take_map(2'd1, "directed map");
    take_map(2'd1, "map after hand-over");
    take_map(2'd3, "map of another tag");

    // first positions when several sources report in the same cycle
    evs[0] = '{code: EV_STROBE, tag: 2'd0, a: 32'd0, b: 32'h0000_0011};
    evs[1] = '{code: EV_BCR_JUMP, tag: 2'd0, a: 32'd0, b: 32'h0000_0022};
    evs[2] = '{code: EV_HIST_DBE, tag: 2'd0, a: 32'h0000_2005, b: 32'd0};
    evs[3] = '{code: EV_EXCLUDED, tag: 2'd0, a: 32'h0000_1003, b: 32'd0};
    evs[4] = '{code: EV_HIST_POISON, tag: 2'd0, a: 32'h0000_6006, b: 32'd0};
    evs[5] = '{code: EV_EXCLUDED, tag: 2'd0, a: 32'h0000_0003, b: 32'd0};
    drive_events(6'b111111, evs, 1'b0);
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd3, a: 32'd77, b: 32'd88};
    evs[1] = '{code: EV_SLOT_DBE, tag: 2'd3, a: 32'h0000_0101, b: 32'd0};
    evs[2] = '{code: EV_SLOT_DBE, tag: 2'd3, a: 32'h0000_0202, b: 32'd0};
    evs[3] = '{code: EV_DELAY_SBE, tag: 2'd3, a: 32'd0, b: 32'd0};
    evs[4] = '{code: EV_BCR_MISSING, tag: 2'd3, a: 32'd0, b: 32'd0};
    evs[5] = '{code: EV_BCR_EARLY, tag: 2'd3, a: 32'd0, b: 32'd0};
    drive_events(6'b111111, evs, 1'b0);
    idle_events();
    check(model_map[0].hist_first == 32'h8000_4005 && model_map[3].nibble == 77,
          "first position model sanity");
    check(model_map[0].excl_first == 32'h8000_0003, "port order model sanity");
    take_map(2'd0, "first positions");
    take_map(2'd3, "opening with other events in the same cycle");

    // saturation of the byte counters
    for (int c = 0; c < 100; c++) begin
      foreach (evs[s])
      evs[s] = '{code: (s % 2) ? EV_COEF_LOAD : EV_BCR_EARLY, tag: 2'd2, a: 32'd0, b: 32'd0};
      drive_events(6'b111111, evs, 1'b0);
    end
    idle_events();
    check(model_map[2].w7.bcr_count == 8'hFF && model_map[2].w14.coef_events == 8'hFF,
          "saturation model sanity");
    take_map(2'd2, "saturated map");

    // AUXILIARY EVENTS: counts, lowest bunch first whatever the order, bunch from a[11:0] alone
    foreach (evs[s]) evs[s] = '0;
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd2, a: 32'd55, b: 32'd66};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_AUX_SBE, tag: 2'd2, a: 32'd7, b: 32'd0};
    evs[2] = '{code: EV_AUX_DBE, tag: 2'd2, a: 32'hFFFF_F100, b: 32'd0};
    evs[3] = '{code: EV_AUX_DBE, tag: 2'd2, a: 32'h0000_70FF, b: 32'd0};
    evs[5] = '{code: EV_AUX_SBE, tag: 2'd1, a: 32'd8, b: 32'd0};
    evs[AUX_SRC] = '{code: EV_AUX_DBE, tag: 2'd2, a: 32'h0000_0101, b: 32'd0};
    drive_events(7'b1101101, evs, 1'b0);
    evs[AUX_SRC] = '{code: EV_AUX_DBE, tag: 2'd2, a: 32'h0000_0050, b: 32'd0};
    evs[1] = '{code: EV_AUX_SBE, tag: 2'd2, a: 32'h0000_0050, b: 32'd0};
    drive_events(7'b1000010, evs, 1'b0);
    evs[AUX_SRC] = '{code: EV_AUX_DBE, tag: 2'd2, a: 32'h0000_0200, b: 32'd0};
    drive_events(7'b1000000, evs, 1'b0);
    idle_events();
    check(
        model_map[2].aux_dbe == 16'd5 && model_map[2].aux_sbe == 16'd2 &&
          model_map[2].aux_first == 32'h8000_0050 && model_map[1].aux_sbe == 16'd1,
        "auxiliary model sanity");
    take_map(2'd2, "auxiliary events");
    take_map(2'd1, "auxiliary event of another tag");

    // The auxiliary histogram raises one event per crossing at most, so saturation needs every source.
    for (int c = 0; c < 65536 / NUM_SOURCES + 10; c++) begin
      foreach (evs[s]) evs[s] = '{code: EV_AUX_SBE, tag: 2'd0, a: 32'(c % 4096), b: 32'd0};
      drive_events('1, evs, 1'b0);
    end
    for (int c = 0; c < 65536 / NUM_SOURCES + 10; c++) begin
      foreach (evs[s])
      evs[s] = '{code: EV_AUX_DBE, tag: 2'd0, a: 32'(4095 - c % 4096), b: 32'd0};
      drive_events('1, evs, 1'b0);
    end
    idle_events();
    check(
        model_map[0].aux_sbe == 16'hFFFF && model_map[0].aux_dbe == 16'hFFFF &&
          model_map[0].aux_first == 32'h8000_0000,
        "auxiliary saturation model sanity");
    take_map(2'd0, "saturated auxiliary counts");

    // HELD TAG REOPENED: the auxiliary fields go on into the map of the new nibble
    foreach (evs[s]) evs[s] = '0;
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd100, b: 32'd200};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '0;
    evs[2] = '{code: EV_AUX_SBE, tag: 2'd1, a: 32'd9, b: 32'd0};
    evs[AUX_SRC] = '{code: EV_AUX_DBE, tag: 2'd1, a: 32'd9, b: 32'd0};
    drive_events(7'b1000100, evs, 1'b0);
    idle_events();
    map_bus.held[1] = 1'b1;
    repeat (3) @(negedge clk);
    held_map = model_map[1];
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd104, b: 32'd300};
    evs[AUX_SRC] = '{code: EV_AUX_DBE, tag: 2'd1, a: 32'd3, b: 32'd0};
    drive_events(7'b1000001, evs, 1'b0);
    idle_events();
    held_map.aux_dbe = 16'd2;
    held_map.aux_first = 32'h8000_0003;
    model_map[1] = held_map;
    repeat (3) @(negedge clk);
    take_map(2'd1, "held map with a reopening");
    map_bus.held[1] = 1'b0;
    held_map.nibble = 104;
    held_map.first_orbit = 300;
    model_map[1] = held_map;
    repeat (3) @(negedge clk);
    take_map(2'd1, "released map of the reopening nibble");

    // SCAN WORD: set after the opening, bit 30 from EV_STEP_UNCERTAIN
    foreach (evs[s]) evs[s] = '0;
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd2, a: 32'd300, b: 32'd400};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd2, a: 32'h8000_0011, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_STEP_UNCERTAIN, tag: 2'd3, a: 32'd0, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    check(model_map[2].scan == 32'h8000_0011 && model_map[3].scan == 32'h4000_0000,
          "scan word model sanity");
    take_map(2'd2, "scan word after an opening");
    take_map(2'd3, "step-uncertain bit of another tag");
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd3, a: 32'd301, b: 32'd401};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd3, a: 32'hC000_0012, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_STEP_UNCERTAIN, tag: 2'd3, a: 32'd0, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    take_map(2'd3, "scan word opened uncertain");
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd3, a: 32'd302, b: 32'd402};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    check(model_map[3].scan == 32'h0, "scan word model cleared by an opening");
    take_map(2'd3, "scan word cleared by an opening");

    // HELD TAG REOPENED IN SCAN MODE: the new scan word waits with the nibble number, and bit 30
    // of the held map goes on into the released one
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd500, b: 32'd600};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd1, a: 32'h8000_0005, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    map_bus.held[1] = 1'b1;
    repeat (3) @(negedge clk);
    held_map = model_map[1];
    evs[0]   = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd504, b: 32'd700};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd1, a: 32'h8000_0006, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    repeat (2) @(negedge clk);
    check(u_err_mgr.g_map[1].u_map.map_q.scan === 32'h8000_0005, "held scan word overwritten");
    evs[0] = '{code: EV_STEP_UNCERTAIN, tag: 2'd1, a: 32'd0, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    held_map.scan = 32'hC000_0005;
    model_map[1]  = held_map;
    take_map(2'd1, "held map reopened in scan mode");
    map_bus.held[1] = 1'b0;
    held_map.nibble = 504;
    held_map.first_orbit = 700;
    held_map.scan = 32'hC000_0006;
    model_map[1] = held_map;
    repeat (3) @(negedge clk);
    take_map(2'd1, "released map of the nibble reopened in scan mode");

    // the release comes before the scan word, which then goes to the map itself
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd508, b: 32'd800};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_STEP_UNCERTAIN, tag: 2'd1, a: 32'd0, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    map_bus.held[1] = 1'b1;
    repeat (3) @(negedge clk);
    held_map = model_map[1];
    evs[0]   = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd512, b: 32'd900};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    model_map[1] = held_map;
    take_map(2'd1, "held map before its reopening's scan word");
    map_bus.held[1] = 1'b0;
    held_map.nibble = 512;
    held_map.first_orbit = 900;
    held_map.scan = 32'h4000_0000;
    model_map[1] = held_map;
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd1, a: 32'h8000_0007, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    check(model_map[1].scan == 32'hC000_0007, "late scan word model sanity");
    take_map(2'd1, "released map with a late scan word");

    // a reopening without scan mode releases a zero scan word, with bit 30 of the held map
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd0, a: 32'd516, b: 32'd1000};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd0, a: 32'h8000_0009, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    map_bus.held[0] = 1'b1;
    repeat (3) @(negedge clk);
    held_map = model_map[0];
    evs[0]   = '{code: EV_NIB_OPEN, tag: 2'd0, a: 32'd520, b: 32'd1100};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    map_bus.held[0] = 1'b0;
    repeat (3) @(negedge clk);
    held_map.nibble = 520;
    held_map.first_orbit = 1100;
    held_map.scan = '0;
    model_map[0] = held_map;
    take_map(2'd0, "map reopened with scan mode off");

    // random traffic with hand-over and soft reset
    for (int c = 0; c < 600; c++) begin
      @(negedge clk);
      random_cycle(1'b1);
      if ($urandom_range(0, 19) == 0) take_map(NTAG_W'($urandom), "random map", 1'b1);
    end
    idle_events();
    for (int t = 0; t < NUM_MAPS; t++) take_map(NTAG_W'(t), "map after random traffic");
    repeat (4) @(negedge clk);
    check_em_counts("after event traffic");

    // soft reset clears every map
    foreach (evs[s]) evs[s] = '0;
    evs[2] = '{code: EV_HIST_SBE, tag: 2'd0, a: 32'd1, b: 32'd0};
    drive_events(6'b000100, evs, 1'b0);
    drive_events(6'b000000, evs, 1'b1);
    idle_events();
    take_map(2'd0, "map after soft reset");

    bus_write(REG_CLEAR, 32'h1);
    foreach (model_count[i]) model_count[i] = 0;
    foreach (rf_expect[i]) rf_expect[i] = 0;
    repeat (4) @(negedge clk);
    check_em_counts("after clear");

    // RECOVERY: a fault counts once, sets the timeout bit of its tag and waits for a boundary
    raise_fault(0, 1'b0, 2'd2);
    repeat (20) @(negedge clk);
    check(reinit_pulses == 0, "reinit before a nibble boundary");
    check(recovery_pending === 1'b1, "no recovery pending after a fault");
    crossing(1'b0, 1'b1, 12'd5);
    crossing(1'b0, 1'b1, 12'd0);
    check(reinit_pulses == 0, "reinit at an orbit start inside a nibble");
    crossing(1'b1, 1'b1, 12'd0);
    check(reinit_pulses == 1, "no reinit at the first crossing of a restart orbit");
    check(recovery_pending === 1'b0, "recovery still pending after reinit");
    raise_fault(0, 1'b0, 2'd2);
    crossing(1'b1, 1'b1, 12'd1);
    crossing(1'b0, 1'b1, 12'd0);
    check(reinit_pulses == 1, "reinit inside or after a restart orbit");
    crossing(1'b1, 1'b1, 12'd0);
    check(reinit_pulses == 2, "no reinit at the next restart orbit");
    crossing(1'b0, 1'b1, 12'd1);
    crossing(1'b1, 1'b1, 12'd0);
    check(reinit_pulses == 2, "second reinit without a new fault");
    take_map(2'd2, "map after an illegal state");

    // two units fault, one by timeout; the run stops, so the next orbit start recovers
    raise_fault(1, 1'b1, 2'd3);
    raise_fault(2, 1'b0, 2'd3);
    crossing(1'b0, 1'b0, 12'd3);
    check(reinit_pulses == 2, "reinit outside a run away from an orbit start");
    crossing(1'b0, 1'b0, 12'd0);
    check(reinit_pulses == 3, "no reinit at an orbit start outside a run");
    take_map(2'd3, "map after a timeout and an illegal state");

    // one flipped copy of the pending flag neither starts nor loses a recovery
    @(negedge clk);
    u_err_mgr.u_pending.g_copy[1].u_copy.state = 1'b1;
    crossing(1'b1, 1'b1, 12'd0);
    check(reinit_pulses == 3, "reinit from one flipped copy of the pending flag");
    raise_fault(0, 1'b1, 2'd0);
    repeat (3) @(negedge clk);
    u_err_mgr.u_pending.g_copy[0].u_copy.state = 1'b0;
    @(negedge clk);
    rcv_mu.fault = 1'b0;  // a unit may drop its line, the flag holds the recovery
    crossing(1'b0, 1'b1, 12'd0);
    crossing(1'b1, 1'b1, 12'd0);
    check(reinit_pulses == 4, "recovery lost after a flipped copy of the pending flag");
    take_map(2'd0, "map after a timeout");

    // PARITY EVENTS: ag_parity only for the afterglow unit
    foreach (evs[s]) evs[s] = '0;
    evs[4] = '{code: EV_PARITY, tag: 2'd1, a: {UNIT_AG, 4'd2, 24'd5}, b: 32'd0};
    evs[5] = '{code: EV_PARITY, tag: 2'd2, a: {UNIT_FMT, 4'd2, 24'd17}, b: 32'd0};
    drive_events(6'b110000, evs, 1'b0);
    evs[3] = '{code: EV_ILLEGAL, tag: 2'd1, a: 32'(UNIT_MU), b: 32'd0};
    evs[4] = '{code: EV_PARITY, tag: 2'd3, a: {UNIT_MU, 4'd1, 24'd9}, b: 32'd0};
    evs[5] = '{code: EV_NONE, tag: 2'd0, a: 32'd0, b: 32'd0};
    drive_events(6'b011000, evs, 1'b0);
    idle_events();
    check(
        model_map[1].w14.ag_parity && !model_map[2].w14.ag_parity && model_map[2].w7.parity &&
          model_map[1].w7.timeout,
        "parity model sanity");
    take_map(2'd1, "map with afterglow parity");
    take_map(2'd2, "map with formatter parity");
    take_map(2'd3, "map with mu parity");

    // BACKGROUND COUNTERS: their EV_PARITY sets the map's parity bit alone and is counted, and the
    // first jump of one cycle follows the source order, with the counters after the auxiliary
    // histogram and before the mu unit
    foreach (evs[s]) evs[s] = '0;
    evs[BKG_SRC] = '{code: EV_PARITY, tag: 2'd0, a: {UNIT_BKG, 4'd2, 24'd7}, b: 32'd0};
    drive_events(8'b1000_0000, evs, 1'b0);
    evs[AUX_SRC] = '{code: EV_BCR_JUMP, tag: 2'd1, a: 32'd0, b: 32'h0001_0111};
    evs[BKG_SRC] = '{code: EV_BCR_JUMP, tag: 2'd1, a: 32'd0, b: 32'h0002_0222};
    evs[3] = '{code: EV_STROBE, tag: 2'd1, a: 32'd0, b: 32'h0003_0333};
    drive_events(8'b1100_1000, evs, 1'b0);
    evs[BKG_SRC] = '{code: EV_STROBE, tag: 2'd2, a: 32'd0, b: 32'h0004_0444};
    evs[3] = '{code: EV_BCR_JUMP, tag: 2'd2, a: 32'd0, b: 32'h0005_0555};
    drive_events(8'b1000_1000, evs, 1'b0);
    evs[2] = '{code: EV_BCR_JUMP, tag: 2'd3, a: 32'd0, b: 32'h0006_0666};
    evs[BKG_SRC] = '{code: EV_STROBE, tag: 2'd3, a: 32'd0, b: 32'h0007_0777};
    drive_events(8'b1000_0100, evs, 1'b0);
    idle_events();
    check(
        model_map[0].w7.parity && !model_map[0].w14.ag_parity && model_map[1].jump_pos == 32'h0001_0111 &&
          model_map[2].jump_pos == 32'h0004_0444 && model_map[3].jump_pos == 32'h0006_0666,
        "background source model sanity");
    take_map(2'd0, "map with background counter parity");
    take_map(2'd1, "first jump of the auxiliary histogram before the background counters");
    take_map(2'd2, "first jump of the background counters before the mu unit");
    take_map(2'd3, "first jump of the accumulator before the background counters");
    repeat (4) @(negedge clk);
    check_em_counts("after background counter events");

    // MAP WORD PARITY: a flipped map bit is handed over as stored with the parity bit set
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd1, a: 32'd4321, b: 32'd8765};
    drive_events(6'b000001, evs, 1'b0);
    idle_events();
    repeat (3) @(negedge clk);
    u_err_mgr.g_map[1].u_map.map_q.hist_first[4] = ~u_err_mgr.g_map[1].u_map.map_q.hist_first[4];
    model_map[1].hist_first[4] = ~model_map[1].hist_first[4];
    repeat (10) @(negedge clk);
    model_map[1].w7.parity = 1'b1;
    model_count[EV_PARITY]++;
    take_map(2'd1, "map with a flipped bit");
    take_map(2'd1, "map after a parity failure");

    // the index of EV_PARITY names the lowest failing record word, here 16 and then 15
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd2, a: 32'd4322, b: 32'd8766};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    repeat (3) @(negedge clk);
    u_err_mgr.g_map[2].u_map.map_q.aux_first[3] = ~u_err_mgr.g_map[2].u_map.map_q.aux_first[3];
    model_map[2].aux_first[3] = ~model_map[2].aux_first[3];
    repeat (3) @(negedge clk);
    check(u_err_mgr.g_map[2].u_map.bad_word === 5'd16, "failing word 16 not named");
    u_err_mgr.g_map[2].u_map.map_q.aux_dbe[0] = ~u_err_mgr.g_map[2].u_map.map_q.aux_dbe[0];
    model_map[2].aux_dbe[0] = ~model_map[2].aux_dbe[0];
    repeat (3) @(negedge clk);
    check(u_err_mgr.g_map[2].u_map.bad_word === 5'd15, "failing word 15 not named");
    model_map[2].w7.parity = 1'b1;
    model_count[EV_PARITY]++;
    fork
      take_map(2'd2, "map with flipped auxiliary words");
      begin
        wait (u_err_mgr.source_valid[MAP_PARITY_SRC] === 1'b1);
        check_eq(u_err_mgr.source_ev[MAP_PARITY_SRC].a, {UNIT_EM, 4'd1, 24'd15},
                 "map parity event");
      end
    join
    // a failing scan word is named as record word 17
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd3, a: 32'd4323, b: 32'd8767};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd3, a: 32'h8000_0100, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    repeat (3) @(negedge clk);
    u_err_mgr.g_map[3].u_map.map_q.scan.step[9] = ~u_err_mgr.g_map[3].u_map.map_q.scan.step[9];
    model_map[3].scan.step[9] = ~model_map[3].scan.step[9];
    repeat (3) @(negedge clk);
    check(u_err_mgr.g_map[3].u_map.bad_word === 5'd17, "failing word 17 not named");
    model_map[3].w7.parity = 1'b1;
    model_count[EV_PARITY]++;
    take_map(2'd3, "map with a flipped scan word");

    // a flip in the stored scan word of a reopening fails the released word
    evs[0] = '{code: EV_NIB_OPEN, tag: 2'd3, a: 32'd4324, b: 32'd8768};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    map_bus.held[3] = 1'b1;
    repeat (3) @(negedge clk);
    held_map = model_map[3];
    evs[0]   = '{code: EV_NIB_OPEN, tag: 2'd3, a: 32'd4328, b: 32'd8769};
    drive_events(7'b0000001, evs, 1'b0);
    evs[0] = '{code: EV_SCAN_OPEN, tag: 2'd3, a: 32'h8000_0200, b: 32'd0};
    drive_events(7'b0000001, evs, 1'b0);
    idle_events();
    repeat (2) @(negedge clk);
    u_err_mgr.g_map[3].u_map.reopen_store.scan.step[0] =
        ~u_err_mgr.g_map[3].u_map.reopen_store.scan.step[0];
    model_map[3] = held_map;
    take_map(2'd3, "held map with a flipped stored scan word");
    map_bus.held[3] = 1'b0;
    held_map.nibble = 4328;
    held_map.first_orbit = 8769;
    held_map.scan = 32'h8000_0201;
    held_map.w7.parity = 1'b1;
    model_map[3] = held_map;
    model_count[EV_PARITY]++;
    repeat (3) @(negedge clk);
    check(u_err_mgr.g_map[3].u_map.bad_word === 5'd17, "failing stored scan word not named");
    take_map(2'd3, "released map with a flipped stored scan word");

    repeat (4) @(negedge clk);
    check_em_counts("after recovery and parity events");

    // SELF-TEST, PASSING
    bus_write(REG_SELFTEST, 32'h1);
    expect_read(REG_STATUS, 32'h0000_000C, "status during self-test");
    bus_write(REG_CONTROL, 32'h1);
    bus_write(REG_BC_OFFSET, 32'h5);
    expect_read(REG_CONTROL, 32'h0, "run refused during self-test");
    rf_expect[RFC_RUN_REFUSED]++;
    rf_expect[RFC_WRITE_REFUSED]++;
    bus_write(REG_COEF_HT2 + 10'd10, 32'hFFFF_FFFF);
    rf_expect[RFC_WRITE_REFUSED]++;
    bus_write(REG_TEMPLATE_SELECT1, 32'h3C3C_C3C3);
    shadow[REG_TEMPLATE_SELECT1] = 32'h3C3C_C3C3;
    check_config("with template writes during self-test");
    wait_selftest_done();
    expect_read(REG_SELFTEST_RESULT, 32'h0, "self-test result of good RAMs");
    expect_read(REG_STATUS, 32'h0000_0015, "status after self-test");
    check_rams_zero("after a passing self-test");
    for (int w = 0; w < COEF_WORDS; w += 5) begin
      expect_read(coef_reg_addr(w), 32'h0, "coefficient word after self-test");
      coef_shadow[w] = '0;
    end
    foreach (coef_shadow[w]) coef_shadow[w] = '0;
    coef_client_burst(1'b0, 20);

    // SELF-TEST, FAILING: flips land on words that the current element has not reached yet
    bus_write(REG_SELFTEST, 32'h1);
    wait (u_err_mgr.u_selftest.state == 4'd5 && u_err_mgr.u_selftest.addr < 14'd300);
    @(negedge clk);
    g_acc[2].u_ram.g_macro.g_row[0].g_col[0].g_k2.u_macro.u_core.flip(100, 7);
    u_aux_ram.g_macro.g_row[0].g_col[0].g_k4.u_macro.u_core.flip(100, 200);
    g_fmt[1].u_aux_ram.g_macro.g_row[0].g_col[0].g_k4.u_macro.u_core.flip(50, 3);
    coef_flip(2, 3, 0);
    wait_selftest_done();
    expect_read(REG_SELFTEST_RESULT,
                (32'h1 << (8 + 2)) | (32'h1 << (14 + 2)) | (32'h1 << 17) | (32'h1 << (18 + 1)),
                "self-test result with four upsets");
    check_rams_zero("after a failing self-test");
    check_rf_counts("at the end");

    // SELF-TEST OVER THE TEMPLATE WORDS: flips in template 2 and in the top word, in the second row
    bus_write(REG_SELFTEST, 32'h1);
    wait (u_err_mgr.u_selftest.state == 4'd5 && u_err_mgr.u_selftest.addr > 14'(COEF_WORDS + 4));
    @(negedge clk);
    coef_flip(1, template_word(2, 5), 9);
    coef_flip(0, COEF_WORDS - 1, 31);
    wait_selftest_done();
    expect_read(REG_SELFTEST_RESULT, (32'h1 << 14) | (32'h1 << 15),
                "self-test result with upsets in the template words");
    check_rams_zero("after a self-test with upsets in the template words");
    check_rf_counts("after the self-test of the template words");

    // COEFFICIENT UPSETS IN ADJACENT WORDS, both repaired on one pass
    coef_shadow[20] = 32'hA5C3_0F96;
    coef_shadow[21] = 32'h3C69_E187;
    bus_write(coef_reg_addr(20), coef_shadow[20]);
    bus_write(coef_reg_addr(21), coef_shadow[21]);
    wait (u_regfile.u_coef.scrub_addr == COEF_ADDR_W'(10));
    @(negedge clk);
    coef_flip(1, 20, 4);
    coef_flip(0, 21, 30);
    wait (u_regfile.u_coef.scrub_addr == COEF_ADDR_W'(22));
    @(negedge clk);
    check(coef_peek(1, 20) === coef_shadow[20],
          "word 20 not repaired on the scrubber's first pass");
    check(coef_peek(0, 21) === coef_shadow[21],
          "word 21 not repaired on the pass that repaired word 20");
    for (int w = 20; w < 22; w++) begin
      coef_client_read(1'b1, w, data, disagree);
      check_eq(data, coef_shadow[w], $sformatf("client read of word %0d after scrubbing", w));
      check(disagree === 1'b0, $sformatf("disagreement left on word %0d", w));
    end

    // CLEAR AFTER A SECOND RESET, with one copy of its flag and one of its address flipped
    for (int w = 0; w < COEF_WORDS; w++) begin
      coef_shadow[w] = $urandom | 32'h1;
      bus_write(coef_reg_addr(w), coef_shadow[w]);
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (6) @(negedge clk);
    u_regfile.u_coef.u_clear.g_copy[0].u_copy.state[COEF_ADDR_W] = 1'b0;
    repeat (5) @(negedge clk);
    u_regfile.u_coef.u_clear.g_copy[2].u_copy.state[COEF_ADDR_W-1] =
        ~u_regfile.u_coef.u_clear.g_copy[2].u_copy.state[COEF_ADDR_W-1];
    expect_read(REG_TEMPLATE_SELECT0, 32'h0, "template selection 0 after a reset");
    expect_read(REG_TEMPLATE_SELECT1, 32'h0, "template selection 1 after a reset");
    bus_write(REG_COEF_HT1, 32'hFFFF_FFFF);
    bus_write(REG_COEF_HT3 + 10'd63, 32'hFFFF_FFFF);
    bus_write(REG_TEMPLATE_SELECT1, 32'h8000_0001);
    expect_read(REG_TEMPLATE_SELECT1, 32'h8000_0001, "template selection written during the clear");
    check(cfg_bus.cfg.template_sel[31] === 2'd2 && cfg_bus.cfg.template_sel[16] === 2'd1,
          "template selection written during the clear not in the configuration");
    check(u_regfile.u_coef.clearing === 1'b1, "coefficient clear ended before the writes");
    wait_clear_done("with flipped copies");
    check_coef_cleared("with flipped copies");
    check(
        u_regfile.u_coef.u_clear.g_copy[0].u_copy.state === u_regfile.u_coef.u_clear.g_copy[2].u_copy.state,
        "clear copies differ after the clear");
    foreach (coef_shadow[w]) coef_shadow[w] = '0;
    foreach (rf_expect[i]) rf_expect[i] = 0;
    rf_expect[RFC_WRITE_REFUSED] = 2;
    coef_client_burst(1'b0, 20);
    repeat (4 * COEF_WORDS + 20) @(negedge clk);
    check_rf_counts("after the clear with flipped copies");

    if (errors == 0) $display("RESULT: PASS tb_regs");
    else $display("RESULT: FAIL tb_regs (%0d errors)", errors);
    $finish;
  end

endmodule
