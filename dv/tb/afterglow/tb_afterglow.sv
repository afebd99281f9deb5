// Unit testbench of the afterglow correction against a recursion model.
module tb_afterglow;
  import ulm_pkg::*;

  localparam int WATCHDOG = 2_000_000;
  localparam int FULL_STEPS = 2 * 4096 * 32;  // K = 128, L = 4096
  // The reload of templates 1 to 3 adds up to 8 cycles per word, as the unit's progress bound allows.
  localparam int OVERHEAD_MAX = 1000 + 3 * 64 * 8;
  localparam int SLOT_ID = 1;

  logic clk;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // WATCHDOG
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("RESULT: FAIL tb_afterglow (watchdog)");
        $fatal(1, "watchdog: test did not finish");
      end
    end
  end

  // DEVICE UNDER TEST
  ulm_ctx_if ctx_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_job_if job_bus ();
  ulm_coef_if coef_bus ();
  ulm_slot_if slot_bus ();
  ulm_cls_if cls_bus ();
  ulm_bist_if #(.NUM_RAMS(1)) bist_bus ();
  ulm_err_if err_bus ();
  ulm_stat_if stat_bus ();
  ulm_rcv_if rcv_bus ();

  ulm_afterglow u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .job  (job_bus),
      .coef (coef_bus),
      .slot (slot_bus),
      .cls  (cls_bus),
      .bist (bist_bus),
      .err  (err_bus),
      .stat (stat_bus),
      .rcv  (rcv_bus)
  );

  initial begin
    ctx_bus.phase = '0;
    ctx_bus.xing = 1'b0;
    ctx_bus.ctx = '0;
    ctx_bus.soft_reset = 1'b0;
    cfg_bus.cfg = '0;
    cfg_bus.ctrl = '0;
    job_bus.start = 1'b0;
    job_bus.slot = '0;
    job_bus.tag = '0;
    rcv_bus.reinit = 1'b0;
    cls_bus.start = 1'b0;
    cls_bus.tag = '0;
    cls_bus.we = 1'b0;
    cls_bus.bunch = '0;
    cls_bus.data = '0;
    bist_bus.cmd = '0;
  end

  // SLOT SERVER
  logic [SLOT_DATA_W-1:0] slot_mem[NUM_SLOTS];
  logic [SLOT_DATA_W-1:0] slot_init[NUM_SLOTS];
  bit slot_dbe[NUM_SLOTS];
  bit slot_sbe[NUM_SLOTS];
  bit slot_wflag[NUM_SLOTS];
  int slot_writes;
  logic [SLOT_RD_LAT-1:0] read_valid;
  logic [SLOT_DATA_W-1:0] read_data[SLOT_RD_LAT];
  logic [SLOT_RD_LAT-1:0] read_dbe;
  logic [SLOT_RD_LAT-1:0] read_sbe;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[SLOT_RD_LAT-2:0], slot_bus.req && !slot_bus.we};
      for (int i = SLOT_RD_LAT - 1; i > 0; i--) begin
        read_data[i] <= read_data[i-1];
        read_dbe[i]  <= read_dbe[i-1];
        read_sbe[i]  <= read_sbe[i-1];
      end
      read_data[0] <= slot_mem[slot_bus.addr];
      read_dbe[0]  <= slot_dbe[slot_bus.addr];
      read_sbe[0]  <= slot_sbe[slot_bus.addr];
      if (slot_bus.req) begin
        if (int'(slot_bus.slot) != SLOT_ID) begin
          fail($sformatf("slot access to slot %0d", slot_bus.slot));
        end
        if (slot_bus.we) begin
          slot_mem[slot_bus.addr] <= slot_bus.wdata;
          slot_dbe[slot_bus.addr] <= 1'b0;
          slot_sbe[slot_bus.addr] <= 1'b0;
          slot_wflag[slot_bus.addr] <= slot_bus.wflag;
          slot_writes <= slot_writes + 1;
        end
      end
    end
  end

  assign slot_bus.rvalid = read_valid[SLOT_RD_LAT-1];
  assign slot_bus.rdata  = read_data[SLOT_RD_LAT-1];
  assign slot_bus.rdbe   = read_valid[SLOT_RD_LAT-1] && read_dbe[SLOT_RD_LAT-1];
  assign slot_bus.rsbe   = read_valid[SLOT_RD_LAT-1] && read_sbe[SLOT_RD_LAT-1];

  // COEFFICIENT STORE
  logic [REG_DATA_W-1:0] coef_mem[COEF_WORDS];
  int coef_disagree_addr = -1;
  bit coef_disagree_all = 1'b0;
  int coef_wait;
  int coef_latency_max = 3;
  logic [COEF_ADDR_W-1:0] coef_addr_seen;

  always @(posedge clk) begin
    coef_bus.ack <= 1'b0;
    if (!rst_n) begin
      coef_wait <= 0;
    end else if (coef_wait > 1) begin
      coef_wait <= coef_wait - 1;
    end else if (coef_wait == 1) begin
      coef_wait <= 0;
      coef_bus.ack <= 1'b1;
      coef_bus.rdata <= coef_mem[coef_addr_seen];
      coef_bus.disagree <= coef_disagree_all || int'(coef_addr_seen) == coef_disagree_addr;
    end else if (coef_bus.req && !coef_bus.ack) begin
      coef_addr_seen <= coef_bus.addr;
      coef_wait <= 1 + ($urandom % coef_latency_max);
    end
  end

  // EVENT MONITOR
  ulm_event_t events[$];

  always @(posedge clk) begin
    if (rst_n && err_bus.valid) begin
      events.push_back(err_bus.ev);
    end
  end

  // REFERENCE MODEL
  // Series t runs y_t[s] = A_t[s mod L] - sum h_t[k] y_t[s-k], and the
  // classes of a bunch are combined from the pass-final values.
  int h[NUM_TEMPLATES][K_MAX+1];
  logic [MU_W-1:0] x[NUM_SLOTS];  // raw value in the slot
  logic [MU_W-1:0] a_class[NUM_SLOTS][NUM_TEMPLATES];
  int n_class[NUM_SLOTS][NUM_TEMPLATES];
  bit class_dbe[NUM_SLOTS];
  bit filled[NUM_SLOTS];
  logic [MUC_W-1:0] muc_model[NUM_SLOTS];
  logic [MUC_W-1:0] pedestal_model;
  int y_clamps;
  int muc_clamps;
  int y_clamps_total = 0;
  int muc_clamps_total = 0;
  int combined_total = 0;
  int no_class_total = 0;

  function automatic int sat(longint value, int bits);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) return int'(high);
    if (value < low) return int'(low);
    return int'(value);
  endfunction

  function automatic int rounded_mean(longint sum, longint count);
    longint magnitude;
    longint quotient;
    if (count == 0) return 0;
    magnitude = (sum < 0) ? -sum : sum;
    quotient  = (2 * magnitude + count) / (2 * count);
    return int'((sum < 0) ? -quotient : quotient);
  endfunction

  function automatic longint reciprocal(int count);
    if (count > 32) count = 32;
    return (65536 + count / 2) / count;
  endfunction

  function automatic int class_total(int b);
    int total = 0;
    for (int t = 0; t < NUM_TEMPLATES; t++) total += n_class[b][t];
    return total;
  endfunction

  function automatic bit took_series(int b, int t);
    return (n_class[b][t] > 0) || (t == 0 && class_total(b) == 0);
  endfunction

  task automatic run_model(input int k, input int len);
    int passes;
    int y[];
    int c[NUM_TEMPLATES][];
    longint acc;
    longint sum;
    longint count;
    longint value;
    passes = 1 + (k + len - 1) / len;
    y_clamps = 0;
    muc_clamps = 0;
    y = new[passes * len];
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      c[t] = new[len];
      for (int s = 0; s < passes * len; s++) begin
        acc = 0;
        for (int j = 1; j <= k && j <= s; j++) begin
          acc += longint'(h[t][j]) * longint'(y[s-j]);
        end
        value = longint'(a_class[s%len][t]) - ((acc + 32768) >>> 16);
        y[s]  = sat(value, Y_W);
        if (t == 0 && longint'(y[s]) != value) y_clamps++;
      end
      for (int b = 0; b < len; b++) begin
        value = (longint'(y[(passes-1)*len+b]) + 1) >>> 1;
        c[t][b] = sat(value, MUC_W);
        if (t == 0 && longint'(c[t][b]) != value) muc_clamps++;
      end
    end
    sum   = 0;
    count = 0;
    for (int b = 0; b < len; b++) begin
      int used = 0;
      int single = 0;
      longint weighted = 0;
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        weighted += longint'(n_class[b][t]) * longint'(c[t][b]);
        if (n_class[b][t] > 0) begin
          used++;
          single = t;
        end
      end
      if (used == 0) begin
        muc_model[b] = MUC_W'(c[0][b]);
        no_class_total++;
      end else if (used == 1) begin
        muc_model[b] = MUC_W'(c[single][b]);
      end else begin
        muc_model[b] = MUC_W'(sat((weighted * reciprocal(class_total(b)) + 32768) >>> 16, MUC_W));
        combined_total++;
      end
      if (!filled[b]) begin
        sum += longint'($signed(muc_model[b]));
        count++;
      end
    end
    pedestal_model = MUC_W'(rounded_mean(sum, count));
    y_clamps_total += y_clamps;
    muc_clamps_total += muc_clamps;
  endtask

  // STIMULUS
  typedef enum int {
    H_RANDOM,
    H_SMALL,
    H_MAX
  } h_mode_e;

  typedef enum int {
    X_RANDOM,
    X_LIMITS
  } x_mode_e;

  typedef enum int {
    FILL_RANDOM,
    FILL_FULL,
    FILL_ABORT_GAP
  } fill_mode_e;

  typedef enum int {
    CLASS_T0,         // every group on template 0
    CLASS_FOUR,       // four classes, with bunches of one class and of none
    CLASS_ONE_GROUP,  // class 1 holds one group, the rest template 0
    CLASS_NO_T3       // classes 0 to 2 only
  } class_mode_e;

  class_mode_e class_mode = CLASS_T0;

  function automatic logic [MU_W-1:0] random_raw(x_mode_e mode);
    int pick = $urandom % 8;
    if (mode == X_LIMITS || pick == 0) return ($urandom % 2 == 1) ? '1 : '0;
    if (pick == 1) return MU_W'($urandom % 64);
    return MU_W'($urandom);
  endfunction

  // CLASS VALUES
  // A class with n_t = 0 takes the raw value, as the mu unit gives it.
  task automatic prepare_class(input int b);
    int left = 32;
    class_dbe[b] = 1'b0;
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      n_class[b][t] = 0;
      a_class[b][t] = x[b];
    end
    case (class_mode)
      CLASS_T0: n_class[b][0] = ($urandom % 16 == 0) ? 0 : 1 + int'($urandom % 32);
      CLASS_ONE_GROUP: begin
        n_class[b][0] = int'($urandom % 32);
        n_class[b][1] = ($urandom % 8 == 0) ? 0 : 1;
      end
      default: begin
        for (int t = 0; t < NUM_TEMPLATES; t++) begin
          if (class_mode == CLASS_NO_T3 && t == 3) continue;
          if ($urandom % 3 != 0) begin
            n_class[b][t] = int'($urandom % 9);
            if (n_class[b][t] > left) n_class[b][t] = left;
            left -= n_class[b][t];
          end
        end
        if ($urandom % 12 == 0) begin
          for (int t = 0; t < NUM_TEMPLATES; t++) n_class[b][t] = 0;
        end
      end
    endcase
    if (class_mode != CLASS_T0) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        if (n_class[b][t] > 0) a_class[b][t] = random_raw(X_RANDOM);
      end
    end
  endtask

  function automatic ulm_cls_t class_word(input int b);
    ulm_cls_t word;
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      word.n[t] = CLS_N_W'(n_class[b][t]);
      word.a[t] = a_class[b][t];
    end
    return word;
  endfunction

  // The readout ahead of a job writes the class values of its nibble.
  task automatic write_classes(input int tag, input int len);
    @(negedge clk);
    cls_bus.start = 1'b1;
    cls_bus.tag = NTAG_W'(tag % NUM_MAPS);
    @(negedge clk);
    cls_bus.start = 1'b0;
    for (int b = 0; b < len; b++) begin
      cls_bus.we = 1'b1;
      cls_bus.bunch = BUNCH_W'(b);
      cls_bus.data = class_word(b);
      @(negedge clk);
    end
    cls_bus.we = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // CLASS RAM UPSETS
  // Bunches below 256 sit in the first macro row.
  int class_flip_bunch[$];
  int class_flip_bit[$];

  task automatic flip_class_bit(input int b, input int bit_index);
    u_dut.u_class.u_ram.g_macro.g_row[0].g_col[0].g_k2.u_macro.u_core.mem[b][bit_index] =
        ~u_dut.u_class.u_ram.g_macro.g_row[0].g_col[0].g_k2.u_macro.u_core.mem[b][bit_index];
  endtask

  task automatic prepare(input int k, input int len, input h_mode_e h_mode, input x_mode_e x_mode,
                         input fill_mode_e fill_mode);
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int j = 0; j <= K_MAX; j++) begin
        case (h_mode)
          H_MAX:   h[t][j] = 32'hFFFF;
          H_SMALL: h[t][j] = (j > k) ? 0 : int'($urandom % 512);
          default: begin
            case ($urandom % 8)
              0: h[t][j] = 32'hFFFF;
              1: h[t][j] = 0;
              default: h[t][j] = int'($urandom % 65536);
            endcase
          end
        endcase
      end
      h[t][0] = 0;
      for (int i = 0; i < H_WORDS; i++) begin
        coef_mem[coef_h_addr(TPL_W'(t), 6'(i))] = {16'(h[t][2*i+2]), 16'(h[t][2*i+1])};
      end
      // words beyond K hold stray values, which must be ignored
      for (int j = k + 1; j <= K_MAX; j++) begin
        h[t][j] = 0;
      end
    end
    for (int i = COEF_GAIN_BASE; i < COEF_FILL_BASE; i++) begin
      coef_mem[i] = $urandom;
    end
    for (int b = 0; b < NUM_SLOTS; b++) begin
      case (fill_mode)
        FILL_FULL: filled[b] = 1'b1;
        FILL_ABORT_GAP: filled[b] = (b >= 3564 && b < 4095) ? 1'b0 : ((b % 40) < 36);
        default: filled[b] = ($urandom % 3) != 0;
      endcase
    end
    for (int i = 0; i < FILL_WORDS; i++) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        coef_mem[COEF_FILL_BASE+i][bit_index] = filled[32*i+bit_index];
      end
    end
    for (int b = 0; b < NUM_SLOTS; b++) begin
      x[b] = random_raw(x_mode);
      slot_mem[b] = {16'($urandom), x[b]};
      slot_init[b] = slot_mem[b];
      slot_dbe[b] = 1'b0;
      slot_sbe[b] = 1'b0;
      slot_wflag[b] = 1'b0;
      prepare_class(b);
    end
    slot_writes = 0;
    coef_disagree_addr = -1;
    events.delete();
    cfg_bus.cfg.afterglow_k = K_W'(k);
    cfg_bus.cfg.orbit_len   = LEN_W'(len);
    if (len < 1 || len > NUM_SLOTS) fail($sformatf("orbit length %0d out of range", len));
  endtask

  task automatic start_job(input int tag);
    write_classes(tag, int'(cfg_bus.cfg.orbit_len));
    foreach (class_flip_bunch[i]) flip_class_bit(class_flip_bunch[i], class_flip_bit[i]);
    class_flip_bunch.delete();
    class_flip_bit.delete();
    @(negedge clk);
    job_bus.start = 1'b1;
    job_bus.slot  = 1'(SLOT_ID);
    job_bus.tag   = NTAG_W'(tag % NUM_MAPS);
    @(negedge clk);
    job_bus.start = 1'b0;
  endtask

  task automatic wait_done(output int took, output logic [MUC_W-1:0] pedestal);
    int begin_cycle = cycles;
    while (!job_bus.done) begin
      @(posedge clk);
      #0.1;
    end
    pedestal = job_bus.pedestal;
    took = cycles - begin_cycle;
    @(posedge clk);
  endtask

  function automatic int count_events(ulm_ev_e code, int a, int tag);
    int n = 0;
    foreach (events[i]) begin
      if (events[i].code == code && int'(events[i].a) == a && int'(events[i].tag) == tag) n++;
    end
    return n;
  endfunction

  task automatic check_results(input string name, input int k, input int len,
                               input logic [MUC_W-1:0] pedestal, input int dbe_bunch);
    int bad = 0;
    for (int b = 0; b < NUM_SLOTS; b++) begin
      logic [SLOT_DATA_W-1:0] expected;
      expected = (b < len) ? {muc_model[b], x[b]} : slot_init[b];
      if (slot_mem[b] !== expected) begin
        if (bad < 5) begin
          fail($sformatf("%s: bunch %0d holds %h, model %h", name, b, slot_mem[b], expected));
        end
        bad++;
      end
      if (b < len && slot_wflag[b] != (b == dbe_bunch || class_dbe[b])) begin
        fail($sformatf("%s: bunch %0d written with wflag %0b", name, b, slot_wflag[b]));
      end
    end
    if (bad > 0) begin
      fail($sformatf("%s: %0d bunch words differ from the model", name, bad));
    end
    if (slot_writes != len) begin
      fail($sformatf("%s: %0d slot writes, expected %0d", name, slot_writes, len));
    end
    if (pedestal !== pedestal_model) begin
      fail($sformatf("%s: pedestal %0d, model %0d", name, $signed(pedestal), $signed(pedestal_model)
           ));
    end
    $display(
        "%s: K = %0d, L = %0d, pedestal %0d, %0d bunch words checked, %0d y and %0d mu clamped",
        name, k, len, $signed(pedestal), len, y_clamps, muc_clamps);
  endtask

  task automatic run_case(input string name, input int k, input int len, input h_mode_e h_mode,
                          input x_mode_e x_mode, input fill_mode_e fill_mode, output int took);
    logic [MUC_W-1:0] pedestal;
    prepare(k, len, h_mode, x_mode, fill_mode);
    run_model(k, len);
    start_job(k % NUM_MAPS);
    wait_done(took, pedestal);
    check_results(name, k, len, pedestal, -1);
    if (events.size() != 0) begin
      fail($sformatf("%s: %0d unexpected events", name, events.size()));
    end
  endtask

  task automatic abort_job(input string name, input int delay);
    prepare(64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM);
    start_job(1);
    repeat (delay) @(posedge clk);
    @(negedge clk);
    ctx_bus.soft_reset = 1'b1;
    @(negedge clk);
    ctx_bus.soft_reset = 1'b0;
    if (job_bus.busy || !stat_bus.ag_idle) fail($sformatf("%s: still busy after the abort", name));
    for (int i = 0; i < 20000; i++) begin
      @(posedge clk);
      if (job_bus.done) fail($sformatf("%s: done after the abort", name));
      if (slot_bus.req) fail($sformatf("%s: slot access after the abort", name));
    end
  endtask


  // FAULT INJECTION
  // An upset is a flipped bit written at the falling edge, the way a particle
  // would leave it for the next rising edge.
  localparam int FAULT_CASE_K = 64;
  localparam int FAULT_CASE_LEN = 200;
  localparam int FAULT_WAIT_MAX = 20000;
  localparam logic [3:0] FIELD_FILL = 4'd3;
  localparam logic [3:0] FIELD_PEDESTAL = 4'd4;
  localparam logic [3:0] FIELD_RESULT = 4'd6;
  localparam logic [3:0] FIELD_SERIES = AG_FIELD_SERIES;

  typedef enum int {
    UPSET_RING,
    UPSET_HIST,
    UPSET_FILL,
    UPSET_RESULT_X,
    UPSET_ACCUMULATOR,
    UPSET_LANE_SUM,
    UPSET_QUOTIENT,
    UPSET_LANE_FLAG,
    UPSET_STATE,
    UPSET_SETTINGS,
    UPSET_FETCH,
    UPSET_Y_VALID,
    UPSET_BUNCH,
    UPSET_PASS,
    UPSET_DIVIDER_STEP,
    UPSET_TAP_OPERAND,
    UPSET_TAP_COPY,
    UPSET_PEDESTAL_ADD,
    UPSET_NONE,
    UPSET_STALL_DRAIN
  } upset_e;

  task automatic wait_steps(input int steps);
    int seen = 0;
    while (seen < steps) begin
      @(posedge clk);
      if (u_dut.step_end) seen++;
    end
    @(negedge clk);
  endtask

  int upset_series = 0;

  task automatic flip_ring(input int t);
    case (t)
      0: begin
        u_dut.g_series[0].u_datapath.g_lane[1].u_lane.ring_q[3][5] =
            ~u_dut.g_series[0].u_datapath.g_lane[1].u_lane.ring_q[3][5];
      end
      1: begin
        u_dut.g_series[1].u_datapath.g_lane[1].u_lane.ring_q[3][5] =
            ~u_dut.g_series[1].u_datapath.g_lane[1].u_lane.ring_q[3][5];
      end
      2: begin
        u_dut.g_series[2].u_datapath.g_lane[1].u_lane.ring_q[3][5] =
            ~u_dut.g_series[2].u_datapath.g_lane[1].u_lane.ring_q[3][5];
      end
      default: begin
        u_dut.g_series[3].u_datapath.g_lane[1].u_lane.ring_q[3][5] =
            ~u_dut.g_series[3].u_datapath.g_lane[1].u_lane.ring_q[3][5];
      end
    endcase
  endtask

  task automatic flip_history(input int t);
    case (t)
      0: u_dut.g_series[0].u_datapath.hist_q[10][7] = ~u_dut.g_series[0].u_datapath.hist_q[10][7];
      1: u_dut.g_series[1].u_datapath.hist_q[10][7] = ~u_dut.g_series[1].u_datapath.hist_q[10][7];
      2: u_dut.g_series[2].u_datapath.hist_q[10][7] = ~u_dut.g_series[2].u_datapath.hist_q[10][7];
      default: begin
        u_dut.g_series[3].u_datapath.hist_q[10][7] = ~u_dut.g_series[3].u_datapath.hist_q[10][7];
      end
    endcase
  endtask

  task automatic apply_upset(input upset_e upset);
    case (upset)
      UPSET_RING: flip_ring(upset_series);
      UPSET_HIST: flip_history(upset_series);
      UPSET_FILL: u_dut.u_fetch.fill_cur_q[20] = ~u_dut.u_fetch.fill_cur_q[20];
      UPSET_RESULT_X: u_dut.result_x_q[2] = ~u_dut.result_x_q[2];
      UPSET_ACCUMULATOR: begin
        u_dut.g_series[0].u_datapath.g_lane[2].u_lane.acc_low[17] =
            ~u_dut.g_series[0].u_datapath.g_lane[2].u_lane.acc_low[17];
      end
      UPSET_LANE_SUM: u_dut.g_series[0].u_datapath.pair_high_q[1][3] = ~u_dut.g_series[0].u_datapath.pair_high_q[1][3];
      UPSET_QUOTIENT: u_dut.u_divider.num_q[1] = ~u_dut.u_divider.num_q[1];
      UPSET_LANE_FLAG: begin
        u_dut.g_series[0].u_datapath.g_lane[0].u_lane.acc_first_q =
            ~u_dut.g_series[0].u_datapath.g_lane[0].u_lane.acc_first_q;
      end
      UPSET_STATE: u_dut.state_q[2] = ~u_dut.state_q[2];
      UPSET_SETTINGS: u_dut.len_q[3] = ~u_dut.len_q[3];
      UPSET_FETCH: u_dut.u_fetch.coef_addr_q[2] = ~u_dut.u_fetch.coef_addr_q[2];
      UPSET_Y_VALID: u_dut.g_series[0].u_datapath.y_valid = ~u_dut.g_series[0].u_datapath.y_valid;
      UPSET_BUNCH: u_dut.bunch_q[3] = ~u_dut.bunch_q[3];
      UPSET_PASS: u_dut.last_pass_q = ~u_dut.last_pass_q;
      UPSET_DIVIDER_STEP: u_dut.u_divider.step_q[1] = ~u_dut.u_divider.step_q[1];
      UPSET_TAP_OPERAND:
      u_dut.g_series[0].u_datapath.g_lane[1].u_lane.y_q[4] = ~u_dut.g_series[0].u_datapath.g_lane[1].u_lane.y_q[4];
      UPSET_TAP_COPY: begin
        u_dut.g_series[0].u_datapath.g_lane[1].u_lane.y_upper_q[14] =
            ~u_dut.g_series[0].u_datapath.g_lane[1].u_lane.y_upper_q[14];
      end
      UPSET_PEDESTAL_ADD: u_dut.pedestal_add_q = ~u_dut.pedestal_add_q;
      default: ;
    endcase
  endtask

  function automatic int count_parity(int tag, logic [3:0] field);
    int n = 0;
    foreach (events[i]) begin
      if (events[i].code == EV_PARITY && int'(events[i].tag) == tag % NUM_MAPS &&
          events[i].a[31:28] == UNIT_AG && events[i].a[27:24] == field) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int count_series(int tag, int series);
    int n = 0;
    foreach (events[i]) begin
      if (events[i].code == EV_PARITY && int'(events[i].tag) == tag % NUM_MAPS &&
          events[i].a[31:28] == UNIT_AG && events[i].a[27:24] == FIELD_SERIES &&
          int'(events[i].a[23:0]) == series) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int count_code(ulm_ev_e code);
    int n = 0;
    foreach (events[i]) begin
      if (events[i].code == code) n++;
    end
    return n;
  endfunction

  // A failed series marks only the bunches whose value took it, and every
  // other bunch is exact. A marked empty bunch moves the pedestal, which
  // raises a pedestal event as well.
  task automatic check_series_marks(input string name, input int tag, input int series,
                                    input bit used, input logic [MUC_W-1:0] pedestal);
    int marked = 0;
    int marked_empty = 0;
    int bad = 0;
    for (int b = 0; b < FAULT_CASE_LEN; b++) begin
      if (slot_wflag[b]) begin
        marked++;
        if (!filled[b]) marked_empty++;
        if (!took_series(b, series)) begin
          fail($sformatf("%s: bunch %0d marked without taking series %0d", name, b, series));
        end
      end else if (slot_mem[b] !== {muc_model[b], x[b]}) begin
        if (bad < 5) begin
          fail($sformatf("%s: unmarked bunch %0d holds %h, model %h", name, b, slot_mem[b],
                         {muc_model[b], x[b]}));
        end
        bad++;
      end
    end
    if (used && marked == 0) fail($sformatf("%s: no bunch marked", name));
    if (!used && marked != 0) fail($sformatf("%s: %0d bunches marked", name, marked));
    if (count_series(tag, series) != 1) begin
      fail($sformatf("%s: %0d events of series %0d", name, count_series(tag, series), series));
    end
    if (count_parity(tag, FIELD_PEDESTAL) != ((marked_empty > 0) ? 1 : 0) ||
        count_code(EV_PARITY) != ((marked_empty > 0) ? 2 : 1)) begin
      fail($sformatf("%s: %0d pedestal events and %0d parity events for %0d marked empty bunches",
                     name, count_parity(tag, FIELD_PEDESTAL), count_code(EV_PARITY), marked_empty));
    end
    if (marked_empty == 0 && pedestal !== pedestal_model) begin
      fail($sformatf("%s: pedestal %0d, model %0d", name, $signed(pedestal),
                     $signed(pedestal_model)));
    end
    $display("%s: series %0d failed, %0d bunches marked, %0d of them empty", name, series, marked,
             marked_empty);
  endtask

  // A series fault in a job of four classes, at step L + 37.
  task automatic series_case(input string name, input upset_e upset, input int series,
                             input class_mode_e mode, input bit used, input int tag);
    int took;
    logic [MUC_W-1:0] pedestal;
    class_mode = mode;
    upset_series = series;
    prepare(FAULT_CASE_K, FAULT_CASE_LEN, H_RANDOM, X_RANDOM, FILL_RANDOM);
    run_model(FAULT_CASE_K, FAULT_CASE_LEN);
    start_job(tag);
    wait_steps(FAULT_CASE_LEN + 37);
    repeat (2) @(negedge clk);
    apply_upset(upset);
    wait_done(took, pedestal);
    repeat (4) @(posedge clk);
    if (rcv_bus.fault) fail($sformatf("%s: fault raised for a series failure", name));
    if (slot_writes != FAULT_CASE_LEN) fail($sformatf("%s: %0d slot writes", name, slot_writes));
    check_series_marks(name, tag, series, used, pedestal);
    class_mode = CLASS_T0;
    upset_series = 0;
  endtask

  // A parity failure leaves the job running to its end. Every raw value must
  // still be in the slot, and the failing word is reported once.
  task automatic parity_case(input string name, input upset_e upset, input logic [3:0] field,
                             input int tag, input int skipped);
    int took;
    logic [MUC_W-1:0] pedestal;
    prepare(FAULT_CASE_K, FAULT_CASE_LEN, H_RANDOM, X_RANDOM, FILL_RANDOM);
    run_model(FAULT_CASE_K, FAULT_CASE_LEN);
    start_job(tag);
    if (upset == UPSET_QUOTIENT) begin
      // late in the division, so that the flipped bit stays inside the quotient
      while (!u_dut.u_divider.busy) @(posedge clk);
      repeat (25) @(posedge clk);
      @(negedge clk);
    end else begin
      wait_steps(FAULT_CASE_LEN + 37);
      // past the step end, so that the result register holds the step's raw value
      repeat (2) @(negedge clk);
    end
    // a lane sum lives for one cycle, and an accumulator is reloaded in the
    // first cycle of a step
    if (upset == UPSET_LANE_SUM) begin
      while (!u_dut.g_series[0].u_datapath.pair_valid_q) @(negedge clk);
    end
    // an operand lives for the cycle of its multiply, and an add flag for one
    // cycle per empty bunch
    if (upset == UPSET_TAP_OPERAND || upset == UPSET_TAP_COPY) begin
      while (!u_dut.g_series[0].u_datapath.operand_q.valid) @(negedge clk);
    end
    if (upset == UPSET_PEDESTAL_ADD) begin
      while (!u_dut.pedestal_add_q) @(negedge clk);
    end
    if (upset == UPSET_ACCUMULATOR) begin
      while (!u_dut.g_series[0].u_datapath.g_lane[2].u_lane.acc_en_q ||
             u_dut.g_series[0].u_datapath.g_lane[2].u_lane.acc_first_q) begin
        @(negedge clk);
      end
    end
    apply_upset(upset);
    wait_done(took, pedestal);
    if (rcv_bus.fault) fail($sformatf("%s: fault raised for a parity failure", name));
    if (count_code(EV_PARITY) == 0) fail($sformatf("%s: parity event after the job ended", name));
    for (int b = 0; b < FAULT_CASE_LEN; b++) begin
      if (slot_mem[b][MU_W-1:0] !== x[b]) begin
        fail($sformatf("%s: raw value of bunch %0d changed to %h", name, b, slot_mem[b][MU_W-1:0]));
      end
    end
    if (slot_writes != FAULT_CASE_LEN - skipped) begin
      fail($sformatf(
           "%s: %0d slot writes, expected %0d", name, slot_writes, FAULT_CASE_LEN - skipped));
    end
    repeat (4) @(posedge clk);
    if (field == FIELD_SERIES) begin
      check_series_marks(name, tag, upset_series, 1'b1, pedestal);
    end else if (count_parity(tag, field) != 1 || count_code(EV_PARITY) != 1) begin
      fail($sformatf(
           "%s: %0d parity events of field %0d, %0d in all, expected one",
           name,
           count_parity(
               tag, field
           ),
           field,
           count_code(
               EV_PARITY
           )
           ));
    end
    $display("%s: job done, one parity event of field %0d, raw values kept", name, field);
  endtask

  task automatic pulse_reinit();
    @(negedge clk);
    rcv_bus.reinit = 1'b1;
    @(negedge clk);
    rcv_bus.reinit = 1'b0;
  endtask

  // An illegal state or a passed bound stops the unit until the reinit. It
  // must neither write a slot word nor end the job while it waits.
  task automatic fault_case(input string name, input upset_e upset, input bit stall, input int tag);
    int writes_at_fault;
    int waited = 0;
    bit stalled = 1'b0;
    prepare(FAULT_CASE_K, FAULT_CASE_LEN, H_RANDOM, X_RANDOM, FILL_RANDOM);
    start_job(tag);
    if (stall && upset == UPSET_STALL_DRAIN) begin
      // a held pedestal add keeps the divider from starting
      wait_steps(FAULT_CASE_LEN / 2);
      // both copies, so that the sums stay equal and only the bound fires
      force u_dut.pedestal_add_q = 1'b1;
      force u_dut.u_pedestal_copy.add_q = 1'b1;
    end else if (stall) begin
      coef_latency_max = 1;
      while (!coef_bus.req) @(posedge clk);
      force coef_bus.ack = 1'b0;
      stalled = 1'b1;
    end else if (upset == UPSET_FETCH) begin
      while (!coef_bus.req) @(posedge clk);
      @(negedge clk);
      apply_upset(upset);
    end else if (upset == UPSET_DIVIDER_STEP) begin
      while (job_bus.busy) @(posedge clk);
      @(negedge clk);
      apply_upset(upset);
    end else begin
      wait_steps(FAULT_CASE_LEN / 2);
      apply_upset(upset);
    end
    if (upset == UPSET_Y_VALID) $assertoff(0, u_dut.u_checker.a_series_lock_step);
    while (!rcv_bus.fault) begin
      @(posedge clk);
      waited++;
      if (job_bus.done) fail($sformatf("%s: job done instead of a fault", name));
      if (waited > 4 * FULL_STEPS) begin
        fail($sformatf("%s: no fault", name));
        break;
      end
    end
    if (stall) begin
      $display("%s: fault %0d cycles after the stall", name, waited);
    end
    if (rcv_bus.timeout !== stall) begin
      fail($sformatf("%s: timeout flag %0b, expected %0b", name, rcv_bus.timeout, stall));
    end
    if (int'(rcv_bus.tag) != tag % NUM_MAPS) begin
      fail($sformatf("%s: fault tag %0d, expected %0d", name, rcv_bus.tag, tag % NUM_MAPS));
    end
    writes_at_fault = slot_writes;
    for (int i = 0; i < FAULT_WAIT_MAX; i++) begin
      @(posedge clk);
      if (job_bus.done) fail($sformatf("%s: done while faulted", name));
      if (slot_bus.req) fail($sformatf("%s: slot access while faulted", name));
      if (!rcv_bus.fault || !job_bus.busy) fail($sformatf("%s: fault not held", name));
    end
    if (slot_writes != writes_at_fault) fail($sformatf("%s: slot written while faulted", name));
    pulse_reinit();
    if (job_bus.busy || rcv_bus.fault || rcv_bus.timeout || !stat_bus.ag_idle) begin
      fail($sformatf("%s: not idle after the reinit", name));
    end
    if (stalled) begin
      release coef_bus.ack;
      coef_latency_max = 3;
    end
    if (stall && upset == UPSET_STALL_DRAIN) begin
      release u_dut.pedestal_add_q;
      release u_dut.u_pedestal_copy.add_q;
    end
    if (upset == UPSET_Y_VALID) $asserton(0, u_dut.u_checker.a_series_lock_step);
    repeat (20) @(posedge clk);
    if (count_code(EV_PARITY) != 0) fail($sformatf("%s: parity event for a fault", name));
    $display("%s: fault held until the reinit, unit idle after it", name);
  endtask

  task automatic readout_during_job(input string name, input int tag);
    int waited = 0;
    prepare(64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM);
    start_job(tag);
    wait_steps(100);
    $assertoff(0, u_dut.u_checker.a_class_write_idle);
    write_classes(tag + 1, 4);
    while (!rcv_bus.fault && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (!rcv_bus.fault || rcv_bus.timeout) fail($sformatf("%s: no processing fault", name));
    if (int'(rcv_bus.tag) != tag % NUM_MAPS) begin
      fail($sformatf("%s: fault tag %0d, expected %0d", name, rcv_bus.tag, tag % NUM_MAPS));
    end
    pulse_reinit();
    $asserton(0, u_dut.u_checker.a_class_write_idle);
    if (job_bus.busy || rcv_bus.fault || !stat_bus.ag_idle) begin
      fail($sformatf("%s: not idle after the reinit", name));
    end
    $display("%s: processing fault of nibble tag %0d", name, tag % NUM_MAPS);
  endtask

  task automatic reinit_job(input string name, input int delay);
    prepare(64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM);
    start_job(1);
    repeat (delay) @(posedge clk);
    pulse_reinit();
    if (job_bus.busy || !stat_bus.ag_idle) fail($sformatf("%s: still busy after the reinit", name));
    for (int i = 0; i < 20000; i++) begin
      @(posedge clk);
      if (job_bus.done) fail($sformatf("%s: done after the reinit", name));
      if (slot_bus.req) fail($sformatf("%s: slot access after the reinit", name));
    end
    if (events.size() != 0) fail($sformatf("%s: %0d events", name, events.size()));
  endtask

  // DIVIDER ALONE
  logic divider_start = 1'b0;
  logic signed [28:0] divider_sum;
  logic [12:0] divider_count;
  logic divider_done;
  logic [MUC_W-1:0] divider_quotient;

  ulm_afterglow_divider #(
      .SUM_W  (29),
      .COUNT_W(13)
  ) u_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (1'b0),
      .start   (divider_start),
      .sum     (divider_sum),
      .count   (divider_count),
      .done    (divider_done),
      .quotient(divider_quotient)
  );

  task automatic divide_case(input longint sum, input int count);
    @(negedge clk);
    divider_sum   = 29'(sum);
    divider_count = 13'(count);
    divider_start = 1'b1;
    @(negedge clk);
    divider_start = 1'b0;
    while (!divider_done) @(negedge clk);
    if (divider_quotient !== MUC_W'(rounded_mean(sum, longint'(count)))) begin
      fail($sformatf(
           "divider: %0d / %0d gave %0d, model %0d",
           sum,
           count,
           $signed(
               divider_quotient
           ),
           rounded_mean(
               sum, longint'(count)
           )
           ));
    end
  endtask

  task automatic divider_tests();
    int count;
    longint sum;
    longint offset;
    divide_case(0, 0);
    divide_case(5, 0);
    divide_case(1, 2);
    divide_case(-1, 2);
    divide_case(3, 2);
    divide_case(-3, 2);
    divide_case(4096 * 32767, 4096);
    divide_case(-4096 * 32768, 4096);
    divide_case(-4095 * 32768, 4096);
    for (int i = 0; i < 200; i++) begin
      count = 1 + int'($urandom % 4096);
      offset = longint'($urandom) % 7 - 3;
      sum = longint'($signed(16'($urandom))) * longint'(count) / 2 + offset;
      if (i % 4 == 0) begin
        sum = (2 * (longint'($urandom) % 1000) + 1) * longint'(count) / 2;
        if ($urandom % 2 == 1) sum = -sum;
      end
      divide_case(sum, count);
    end
    $display("divider: 209 cases checked");
  endtask

  // TEST SEQUENCE
  initial begin
    int took;
    int dbe_bunch;
    int sbe_bunch;
    int disagree_word;
    logic [MUC_W-1:0] pedestal;
    void'($urandom(1));
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (!stat_bus.ag_idle || job_bus.busy) fail("not idle after reset");

    divider_tests();

    run_case("k0", 0, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("k1", 1, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("k4", 4, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("k127", 127, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("k128", 128, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("k128_hmax", 128, MIN_ORBIT, H_MAX, X_LIMITS, FILL_RANDOM, took);
    run_case("k127_small", 127, MIN_ORBIT, H_SMALL, X_RANDOM, FILL_RANDOM, took);
    run_case("k128_small", 128, MIN_ORBIT, H_SMALL, X_LIMITS, FILL_RANDOM, took);
    run_case("k128_full", 128, MIN_ORBIT, H_SMALL, X_LIMITS, FILL_FULL, took);
    run_case("k37_l100", 37, 100, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("k80_l80", 80, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("k128_l128", 128, 128, H_RANDOM, X_LIMITS, FILL_RANDOM, took);
    run_case("k29_l96", 29, 96, H_RANDOM, X_RANDOM, FILL_RANDOM, took);

    // four templates, bit-exact against the four recursions and their combination
    class_mode = CLASS_FOUR;
    run_case("tpl_four_k37_l100", 37, 100, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("tpl_four_k0", 0, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("tpl_four_k1", 1, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    run_case("tpl_four_k16", 16, MIN_ORBIT, H_SMALL, X_RANDOM, FILL_RANDOM, took);
    run_case("tpl_four_k128", 128, MIN_ORBIT, H_SMALL, X_RANDOM, FILL_RANDOM, took);
    run_case("tpl_four_k128_hmax", 128, MIN_ORBIT, H_MAX, X_LIMITS, FILL_RANDOM, took);
    class_mode = CLASS_ONE_GROUP;
    run_case("tpl_one_group_class", 16, MIN_ORBIT, H_SMALL, X_RANDOM, FILL_RANDOM, took);
    class_mode = CLASS_T0;
    if (combined_total == 0 || no_class_total == 0) begin
      fail($sformatf("%0d combined bunches and %0d without a class", combined_total, no_class_total));
    end

    // class RAM errors: bit 40 is bit 8 of A_2, bits 18 and 25 are bits 2 and 9 of A_1
    class_mode = CLASS_FOUR;
    prepare(9, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM);
    class_mode = CLASS_T0;
    class_flip_bunch = '{7, 20, 20};
    class_flip_bit = '{40, 18, 25};
    start_job(3);
    a_class[20][1] ^= MU_W'((1 << 2) | (1 << 9));
    class_dbe[20] = 1'b1;
    run_model(9, MIN_ORBIT);
    wait_done(took, pedestal);
    check_results("class_ram_errors", 9, MIN_ORBIT, pedestal, -1);
    if (count_events(EV_SLOT_SBE, 7, 3) != 2 || count_events(EV_SLOT_DBE, 20, 3) != 2 ||
        events.size() != 4) begin
      fail($sformatf("class_ram_errors: %0d SBE and %0d DBE events, %0d in all, expected 2, 2, 4",
                     count_events(EV_SLOT_SBE, 7, 3), count_events(EV_SLOT_DBE, 20, 3),
                     events.size()));
    end

    // slot errors and a disagreeing coefficient copy
    prepare(9, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM);
    dbe_bunch = 17;
    sbe_bunch = 5;
    disagree_word = 3;
    slot_mem[dbe_bunch][3:0] = ~slot_mem[dbe_bunch][3:0];
    x[dbe_bunch] = slot_mem[dbe_bunch][MU_W-1:0];
    slot_dbe[dbe_bunch] = 1'b1;
    slot_sbe[sbe_bunch] = 1'b1;
    coef_disagree_addr = disagree_word;
    run_model(9, MIN_ORBIT);
    start_job(2);
    wait_done(took, pedestal);
    check_results("slot_errors", 9, MIN_ORBIT, pedestal, dbe_bunch);
    if (count_events(EV_SLOT_DBE, dbe_bunch, 2) != 2) begin
      fail($sformatf(
           "slot_errors: %0d DBE events, expected one per pass",
           count_events(
               EV_SLOT_DBE, dbe_bunch, 2
           )
           ));
    end
    if (count_events(EV_SLOT_SBE, sbe_bunch, 2) != 2) begin
      fail($sformatf(
           "slot_errors: %0d SBE events, expected one per pass",
           count_events(
               EV_SLOT_SBE, sbe_bunch, 2
           )
           ));
    end
    if (count_events(EV_COEF_LOAD, disagree_word, 2) != 1) begin
      fail($sformatf("slot_errors: no coefficient event for word %0d", disagree_word));
    end
    if (events.size() != 5) begin
      fail($sformatf("slot_errors: %0d events, expected 5", events.size()));
    end

    // every coefficient read disagrees and every slot read is corrected
    prepare(20, 200, H_RANDOM, X_RANDOM, FILL_RANDOM);
    coef_disagree_all = 1'b1;
    for (int b = 0; b < 200; b++) begin
      slot_sbe[b] = 1'b1;
    end
    run_model(20, 200);
    start_job(3);
    wait_done(took, pedestal);
    coef_disagree_all = 1'b0;
    check_results("event_storm", 20, 200, pedestal, -1);
    for (int b = 0; b < 200; b++) begin
      if (count_events(EV_SLOT_SBE, b, 3) != 2) fail($sformatf("event_storm: bunch %0d", b));
    end
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int i = 0; i < 10; i++) begin
        if (count_events(EV_COEF_LOAD, int'(coef_h_addr(TPL_W'(t), 6'(i))), 3) != 1) begin
          fail($sformatf("event_storm: word %0d of template %0d", i, t));
        end
      end
    end
    for (int i = 0; i < 7; i++) begin
      if (count_events(EV_COEF_LOAD, COEF_FILL_BASE + i, 3) != 1) begin
        fail($sformatf("event_storm: fill word %0d", i));
      end
    end
    if (events.size() != 447) fail($sformatf("event_storm: %0d events", events.size()));

    // aborts by soft reset in the run and in the load, each followed by a clean job
    abort_job("abort_run", 3000);
    run_case("after_abort_run", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    abort_job("abort_load", 12);
    run_case("after_abort_load", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);


    // working-state parity: the job completes and the next job is exact
    parity_case("parity_ring", UPSET_RING, FIELD_SERIES, 5, 0);
    run_case("after_parity_ring", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    parity_case("parity_hist", UPSET_HIST, FIELD_SERIES, 6, 0);
    run_case("after_parity_hist", 128, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    parity_case("parity_fill", UPSET_FILL, FIELD_FILL, 7, 0);
    run_case("after_parity_fill", 4, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    parity_case("parity_result", UPSET_RESULT_X, FIELD_RESULT, 8, 1);
    run_case("after_parity_result", 1, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    parity_case("parity_quotient", UPSET_QUOTIENT, FIELD_PEDESTAL, 9, 0);
    parity_case("residue_accumulator", UPSET_ACCUMULATOR, FIELD_SERIES, 10, 0);
    run_case("after_residue_accumulator", 128, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    parity_case("residue_lane_sum", UPSET_LANE_SUM, FIELD_SERIES, 11, 0);
    parity_case("lane_flag", UPSET_LANE_FLAG, FIELD_SERIES, 12, 0);
    parity_case("parity_tap_operand", UPSET_TAP_OPERAND, FIELD_SERIES, 13, 0);
    parity_case("parity_tap_copy", UPSET_TAP_COPY, FIELD_SERIES, 15, 0);
    parity_case("parity_pedestal_add", UPSET_PEDESTAL_ADD, FIELD_PEDESTAL, 14, 0);
    run_case("after_parity_quotient", 0, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);

    // a series fault marks only the bunches whose value took that series
    series_case("series_unused_ring", UPSET_RING, 3, CLASS_NO_T3, 1'b0, 20);
    series_case("series_unused_window", UPSET_HIST, 3, CLASS_NO_T3, 1'b0, 21);
    series_case("series_used_window", UPSET_HIST, 1, CLASS_FOUR, 1'b1, 22);
    series_case("series_used_ring", UPSET_RING, 2, CLASS_FOUR, 1'b1, 23);
    run_case("after_series_used_ring", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);

    // a readout that starts during a correction ends it as a processing fault
    readout_during_job("readout_during_job", 18);
    run_case("after_readout_during_job", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);

    // illegal states, a passed bound and a bare reinit: the next job is exact
    fault_case("fault_state", UPSET_STATE, 1'b0, 10);
    run_case("after_fault_state", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("fault_bunch", UPSET_BUNCH, 1'b0, 11);
    run_case("after_fault_bunch", 127, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("fault_pass", UPSET_PASS, 1'b0, 12);
    run_case("after_fault_pass", 128, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("fault_divider_idle", UPSET_DIVIDER_STEP, 1'b0, 13);
    run_case("after_fault_divider_idle", 37, 100, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("fault_settings", UPSET_SETTINGS, 1'b0, 14);
    run_case("after_fault_settings", 80, MIN_ORBIT, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("fault_fetch", UPSET_FETCH, 1'b0, 15);
    run_case("after_fault_fetch", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("fault_y_valid", UPSET_Y_VALID, 1'b0, 16);
    run_case("after_fault_divider_idle", 37, 100, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("timeout_load", UPSET_NONE, 1'b1, 14);
    run_case("after_timeout_load", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    fault_case("timeout_drain", UPSET_STALL_DRAIN, 1'b1, 17);
    run_case("after_timeout_drain", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);
    reinit_job("reinit_run", 3000);
    run_case("after_reinit_run", 64, 200, H_RANDOM, X_RANDOM, FILL_RANDOM, took);

    // full orbit with an abort gap
    run_case("k128_l4096", 128, 4096, H_SMALL, X_RANDOM, FILL_ABORT_GAP, took);
    $display("k128_l4096: %0d cycles from job start to done (steps alone %0d)", took, FULL_STEPS);
    if (took < FULL_STEPS || took > FULL_STEPS + OVERHEAD_MAX) begin
      fail($sformatf(
           "k128_l4096: %0d cycles, expected %0d plus at most %0d", took, FULL_STEPS, OVERHEAD_MAX
           ));
    end
    if (!filled[4095] || filled[4094]) fail("abort gap not set up");

    if (y_clamps_total == 0 || muc_clamps_total == 0) fail("saturation limits never reached");
    errors += u_dut.u_checker.failures;
    $display("%0d cycles of the watchdog's %0d", cycles, WATCHDOG);
    if (errors == 0) begin
      $display("RESULT: PASS tb_afterglow");
    end else begin
      $display("RESULT: FAIL tb_afterglow (%0d errors)", errors);
    end
    $finish;
  end

endmodule
