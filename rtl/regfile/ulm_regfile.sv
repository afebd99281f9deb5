// Register map, triplicated configuration and the coefficient store.
module ulm_regfile (
    input logic clk,
    input logic rst_n,
    ulm_reg_if.slave reg_bus,
    ulm_cfg_if.rf cfg,
    ulm_coef_if.store coef_mu,
    ulm_coef_if.store coef_ag,
    ulm_stat_if.rf stat,
    ulm_bist_if.ram bist
);
  import ulm_pkg::*;

  localparam int COUNT_W = 32;
  localparam int COUNT_IDX_W = $clog2(NUM_RF_COUNT);
  localparam logic [REG_ADDR_W-1:0] COEF_GAIN_LAST = REG_COEF_GAIN + REG_ADDR_W'(GAIN_WORDS - 1);
  localparam logic [REG_ADDR_W-1:0] COEF_FILL_LAST = REG_COEF_FILL + REG_ADDR_W'(FILL_WORDS - 1);
  localparam logic [REG_ADDR_W-1:0] COEF_HT_LAST =
      REG_COEF_HT1 + REG_ADDR_W'((NUM_TEMPLATES - 1) * H_WORDS - 1);
  localparam int H_INDEX_W = $clog2(H_WORDS);

  // BUS STAGE
  logic                  wr_q;
  logic                  rd_q;
  logic [REG_ADDR_W-1:0] addr_q;
  logic [REG_DATA_W-1:0] wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q    <= 1'b0;
      rd_q    <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
    end else begin
      wr_q <= reg_bus.wr;
      rd_q <= reg_bus.rd;
      if (reg_bus.wr || reg_bus.rd) begin
        addr_q  <= reg_bus.addr;
        wdata_q <= reg_bus.wdata;
      end
    end
  end

  // ADDRESS DECODE
  logic is_id;
  logic is_control;
  logic is_clear;
  logic is_selftest;
  logic is_status;
  logic is_result;
  logic is_scan_status;
  logic is_config;
  logic is_template_select;
  logic is_template;  // coefficient word of templates 1 to 3
  logic is_rf_count;
  logic is_em_count;
  logic is_coef;
  logic is_read_only;
  logic is_mapped;
  logic [COEF_ADDR_W-1:0] coef_addr;
  logic [REG_ADDR_W-1:0] template_offset;
  logic [TPL_W-1:0] template_index;

  assign is_id = addr_q == REG_ID;
  assign is_control = addr_q == REG_CONTROL;
  assign is_clear = addr_q == REG_CLEAR;
  assign is_selftest = addr_q == REG_SELFTEST;
  assign is_status = addr_q == REG_STATUS;
  assign is_result = addr_q == REG_SELFTEST_RESULT;
  assign is_scan_status = addr_q == REG_SCAN_STATUS;
  assign is_template_select = (addr_q == REG_TEMPLATE_SELECT0) || (addr_q == REG_TEMPLATE_SELECT1);
  assign is_template = (addr_q >= REG_COEF_HT1) && (addr_q <= COEF_HT_LAST);
  assign is_config   = ((addr_q >= REG_ORBIT_LEN) && (addr_q <= REG_OOT_WINDOW1)) ||
      (addr_q[REG_ADDR_W-1:2] == REG_CHAN_MASK[REG_ADDR_W-1:2]) || (addr_q == REG_SCAN_CONTROL) ||
      (addr_q[REG_ADDR_W-1:4] == REG_GROUP_MASK[REG_ADDR_W-1:4]) || is_template_select;
  assign is_rf_count = addr_q[REG_ADDR_W-1:4] == REG_RF_COUNT[REG_ADDR_W-1:4];
  assign is_em_count = addr_q[REG_ADDR_W-1:6] == REG_EM_COUNT[REG_ADDR_W-1:6];
  assign is_coef     = ((addr_q >= REG_COEF_H) && (addr_q <= COEF_GAIN_LAST)) ||
      ((addr_q >= REG_COEF_FILL) && (addr_q <= COEF_FILL_LAST)) || is_template;
  assign is_read_only = is_id || is_status || is_result || is_scan_status || is_rf_count ||
      is_em_count;
  assign is_mapped = is_read_only || is_control || is_clear || is_selftest || is_config || is_coef;

  // Template 0 and the gain words sit below the fill words in the store, in register order.
  assign template_offset = addr_q - REG_COEF_HT1;
  assign template_index = TPL_W'(template_offset >> H_INDEX_W) + TPL_W'(1);

  always_comb begin
    if (is_template) coef_addr = coef_h_addr(template_index, template_offset[H_INDEX_W-1:0]);
    else if (addr_q >= REG_COEF_FILL)
      coef_addr = COEF_ADDR_W'(addr_q - REG_COEF_FILL + REG_ADDR_W'(COEF_FILL_BASE));
    else coef_addr = COEF_ADDR_W'(addr_q - REG_COEF_H);
  end

  // IDLE AND WRITE GUARDS
  ulm_cfg_t               cfg_voted;
  logic                   run_enable;
  logic                   selftest_start;
  logic                   clear_em;
  logic                   selftest_active;
  logic                   coef_init;
  logic                   idle;
  logic                   write_idle;
  logic                   template_open;
  logic                   config_open;
  logic                   coef_open;
  logic                   value_legal;
  logic                   orbit_legal;
  logic     [NSIZE_W-1:0] nsize_wdata;
  logic     [    K_W-1:0] k_wdata;
  logic                   nsize_short;

  assign selftest_active = stat.em_selftest_busy || selftest_start;
  assign idle = stat.seq_idle && stat.acc_idle && stat.aux_idle && stat.bkg_idle &&
      stat.mu_idle && stat.ag_idle &&
      stat.fmt_idle && !selftest_active && !coef_init;

  // Writes also wait for run enable low, because the sequencer starts a run at the next orbit start.
  assign write_idle = idle && !run_enable;

  // The units copy the selection and the templates 1 to 3 when they start work on a nibble, so these
  // are writable outside idle. A template write is refused while the afterglow unit reloads, so a
  // correction never takes a half-written template, and while the clear or the self-test owns the store.
  assign template_open = !stat.ag_reload && !selftest_active && !coef_init;
  assign config_open   = write_idle || is_template_select;
  assign coef_open     = is_template ? template_open : write_idle;

  assign nsize_wdata = wdata_q[NSIZE_W-1:0];
  assign k_wdata = wdata_q[K_W-1:0];
  assign nsize_short = cfg_voted.nibble_size < NSIZE_W'(NSIZE_MIN);

  // A nibble size below 8 needs scan mode, so either register refuses a write that would leave
  // the pair in that state. The check uses the voted value of the other register.
  always_comb begin
    value_legal = 1'b1;
    if (addr_q == REG_NIBBLE_SIZE)
      value_legal = (nsize_wdata >= NSIZE_W'(NSIZE_SCAN_MIN)) &&
          (nsize_wdata <= NSIZE_W'(NSIZE_MAX)) &&
          ((nsize_wdata >= NSIZE_W'(NSIZE_MIN)) || cfg_voted.scan_mode);
    else if (addr_q == REG_AFTERGLOW_K) value_legal = k_wdata <= K_W'(K_MAX);
    else if (addr_q == REG_SCAN_CONTROL) value_legal = wdata_q[0] || !nsize_short;
  end

  assign orbit_legal = (cfg_voted.orbit_len >= LEN_W'(MIN_ORBIT)) &&
      (cfg_voted.orbit_len <= LEN_W'(NUM_SLOTS));

  // WRITE OUTCOMES
  logic config_write;
  logic coef_write;
  logic write_refused;
  logic run_write;
  logic run_refused;
  logic selftest_request;
  logic selftest_refused;
  logic clear_rf;
  logic bad_address;
  logic run_blocked;

  assign run_blocked      = !orbit_legal || selftest_active || coef_init;
  assign config_write     = wr_q && is_config && config_open && value_legal;
  assign coef_write       = wr_q && is_coef && coef_open;
  assign write_refused    = wr_q && ((is_config && !(config_open && value_legal)) ||
      (is_coef && !coef_open));
  assign run_refused      = wr_q && is_control && wdata_q[0] && run_blocked;
  assign run_write        = wr_q && is_control && !run_refused;
  assign selftest_request = wr_q && is_selftest && wdata_q[0];
  assign selftest_refused = selftest_request && !write_idle;
  assign clear_rf         = wr_q && is_clear && wdata_q[0];
  assign bad_address      = (rd_q && !is_mapped) || (wr_q && (!is_mapped || is_read_only));

  // CONTROL PULSES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selftest_start <= 1'b0;
      clear_em       <= 1'b0;
    end else begin
      selftest_start <= selftest_request && write_idle;
      clear_em       <= wr_q && is_clear && wdata_q[0];
    end
  end

  // CONFIGURATION
  logic                  config_mismatch;
  logic [REG_DATA_W-1:0] config_rdata;

  ulm_regfile_config u_config (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (config_write),
      .addr      (addr_q),
      .wdata     (wdata_q),
      .run_we    (run_write),
      .run_wdata (wdata_q[0]),
      .cfg       (cfg_voted),
      .run_enable(run_enable),
      .mismatch  (config_mismatch),
      .rdata     (config_rdata)
  );

  assign cfg.cfg                 = cfg_voted;
  assign cfg.ctrl.run_enable     = run_enable;
  assign cfg.ctrl.clear_counters = clear_em;
  assign cfg.ctrl.selftest_start = selftest_start;

  // COEFFICIENT STORE
  logic [REG_DATA_W-1:0] coef_rdata;
  logic                  coef_repair;

  ulm_coef_store u_coef (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_we   (coef_write),
      .reg_re   (rd_q && is_coef),
      .reg_addr (coef_addr),
      .reg_wdata(wdata_q),
      .reg_rdata(coef_rdata),
      .repair   (coef_repair),
      .clearing (coef_init),
      .coef_mu  (coef_mu),
      .coef_ag  (coef_ag),
      .bist     (bist)
  );

  // COUNTERS
  logic [     COUNT_W-1:0] rf_count    [NUM_RF_COUNT];
  logic [NUM_RF_COUNT-1:0] count_event;

  // A step that acts outside a run was pending in scan mode, and scan mode changes only by a write
  // frame, never within a crossing of a step frame, so the two step terms never meet in one cycle.
  always_comb begin
    count_event                       = '0;
    count_event[RFC_CMD_OPCODE]       = reg_bus.err_opcode;
    count_event[RFC_CMD_PARITY]       = reg_bus.err_parity;
    count_event[RFC_CMD_RELEASE]      = reg_bus.err_release;
    count_event[RFC_CMD_GUARD]        = reg_bus.err_guard;
    count_event[RFC_READ_BUSY]        = reg_bus.err_busy;
    count_event[RFC_WRITE_REFUSED]    = write_refused;
    count_event[RFC_RUN_REFUSED]      = run_refused;
    count_event[RFC_SELFTEST_REFUSED] = selftest_refused;
    count_event[RFC_CFG_VOTE]         = config_mismatch;
    count_event[RFC_COEF_VOTE]        = coef_repair;
    count_event[RFC_BAD_ADDR]         = bad_address;
    count_event[RFC_STEP_IGNORED]     = (reg_bus.step_seen && !cfg_voted.scan_mode) ||
        stat.seq_step_outside;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_rf) begin
      for (int i = 0; i < NUM_RF_COUNT; i++) rf_count[i] <= '0;
    end else begin
      for (int i = 0; i < NUM_RF_COUNT; i++) begin
        if (count_event[i] && (rf_count[i] != '1)) rf_count[i] <= rf_count[i] + COUNT_W'(1);
      end
    end
  end

  // READ PIPELINE
  logic [REG_DATA_W-1:0] local_rdata;
  logic [REG_DATA_W-1:0] status_word;
  logic                  read_stage1;
  logic                  read_stage2;
  logic                  coef_stage1;
  logic                  coef_stage2;
  logic [REG_DATA_W-1:0] local_stage1;
  logic [REG_DATA_W-1:0] local_stage2;

  assign stat.cnt_addr = addr_q[5:0];

  always_comb begin
    status_word      = '0;
    status_word[0]   = idle;
    status_word[1]   = stat.seq_run;
    status_word[2]   = stat.seq_locked;
    status_word[3]   = stat.em_selftest_busy;
    status_word[4]   = stat.em_selftest_done;
    status_word[5]   = coef_init;
    status_word[9:6] = stat.fmt_slot_state;
  end

  always_comb begin
    local_rdata = '0;
    if (is_id) local_rdata = ID_VALUE;
    else if (is_control) local_rdata = REG_DATA_W'(run_enable);
    else if (is_status) local_rdata = status_word;
    else if (is_result) local_rdata = stat.em_selftest_fail;
    else if (is_scan_status) local_rdata = stat.seq_scan;
    else if (is_config) local_rdata = config_rdata;
    else if (is_rf_count) local_rdata = rf_count[addr_q[COUNT_IDX_W-1:0]];
    else if (is_em_count) local_rdata = stat.cnt_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage1    <= 1'b0;
      read_stage2    <= 1'b0;
      coef_stage1    <= 1'b0;
      coef_stage2    <= 1'b0;
      local_stage1   <= '0;
      local_stage2   <= '0;
      reg_bus.rvalid <= 1'b0;
      reg_bus.rdata  <= '0;
    end else begin
      read_stage1    <= rd_q;
      read_stage2    <= read_stage1;
      coef_stage1    <= rd_q && is_coef;
      coef_stage2    <= coef_stage1;
      local_stage1   <= local_rdata;
      local_stage2   <= local_stage1;
      reg_bus.rvalid <= read_stage2;
      if (read_stage2) reg_bus.rdata <= coef_stage2 ? coef_rdata : local_stage2;
    end
  end

endmodule
