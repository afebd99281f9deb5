// Unit testbench of the auxiliary histogram against a per-bunch word model.
module tb_aux_hist #(
    // Phase (0..10) of the value pulse, which carries the crossing before the one in progress.
    parameter int IN_PHASE = 4
);
  import ulm_pkg::*;

  localparam int MACRO_DEPTH = 256;
  localparam int RAM_ROWS = (NUM_SLOTS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int NIBBLE_ORBITS = 4;  // the unit does not see the nibble size
  localparam int BIN_MAX = (1 << AUX_BIN_W) - 1;
  localparam int COINC_MAX = (1 << AUX_COINC_W) - 1;
  localparam int NUM_CW = 3;
  localparam longint MAX_CYCLES = 64'd20_000_000;

  // codeword c spans bits [CW_LO[c], CW_LO[c] + CW_BITS[c])
  localparam int CW_LO[NUM_CW] = '{0, 88, 176};
  localparam int CW_BITS[NUM_CW] = '{88, 88, 80};

  typedef logic [AUX_WORD_W-1:0] raw_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  ulm_ctx_if ctx_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_aux_if aux ();
  ulm_ardo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_bist_if #(.NUM_RAMS(1)) bist ();

  ulm_aux_hist dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (aux),
      .rdo  (rdo),
      .err  (err),
      .stat (stat),
      .bist (bist)
  );

  // ERRORS AND WATCHDOG
  int errors;
  longint cycles;
  string test_name = "tb_aux_hist";

  initial cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) begin
      $display("RESULT: FAIL %s (watchdog after %0d cycles)", test_name, cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  // REFERENCE CODE
  // Extended Hamming code of the histogram: data bit j sits at the j-th code position that is
  // not a power of two, and the top check bit is the parity of data and Hamming bits.
  function automatic logic [AUX_CHECK_W-1:0] secded_check(input logic [79:0] data, input int width);
    logic [AUX_CHECK_W-2:0] ham;
    int pos;
    ham = '0;
    pos = 0;
    for (int j = 0; j < width; j++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int i = 0; i < AUX_CHECK_W - 1; i++) if (((pos >> i) & 1) != 0) ham[i] ^= data[j];
    end
    return {^{data, ham}, ham};
  endfunction

  // WORD MODEL
  typedef struct {
    int bin[NUM_BINS];
    int coinc[NUM_COINC];
    int oot;
  } fields_t;

  fields_t m_fields[NUM_SLOTS];
  raw_t    m_raw   [NUM_SLOTS];  // stored word, with the flips since the last write
  bit      m_sbe   [NUM_SLOTS]                                                      [NUM_CW];
  bit      m_dbe   [NUM_SLOTS]                                                      [NUM_CW];

  function automatic raw_t encode(input fields_t f, input bit spoil);
    ulm_aux_word_t w;
    for (int k = 0; k < 4; k++) begin
      w.data0[k] = AUX_BIN_W'(f.bin[k]);
      w.data1[k] = AUX_BIN_W'(f.bin[k+4]);
    end
    for (int j = 0; j < NUM_COINC; j++) w.data2.coinc[j] = AUX_COINC_W'(f.coinc[j]);
    w.data2.oot = AUX_BIN_W'(f.oot);
    w.check0 = secded_check(80'(w.data0), AUX_CW01_DATA_W);
    w.check1 = secded_check(80'(w.data1), AUX_CW01_DATA_W);
    w.check2 = secded_check(80'(w.data2), AUX_CW2_DATA_W);
    if (spoil) begin
      w.check0 ^= AUX_CHECK_W'(3);
      w.check1 ^= AUX_CHECK_W'(3);
      w.check2 ^= AUX_CHECK_W'(3);
    end
    return w;
  endfunction

  function automatic bit at_max(input fields_t f);
    bit hit;
    hit = (f.oot == BIN_MAX);
    foreach (f.bin[k]) if (f.bin[k] == BIN_MAX) hit = 1'b1;
    foreach (f.coinc[j]) if (f.coinc[j] == COINC_MAX) hit = 1'b1;
    return hit;
  endfunction

  // EXPECTED RESULTS
  typedef struct packed {
    logic [BUNCH_W-1:0] bunch;
    logic [NTAG_W-1:0]  tag;
    raw_t               word;
  } exp_word_t;

  typedef struct {
    int words;
    int events;
  } pushed_t;

  exp_word_t  exp_words     [$];
  ulm_event_t exp_events    [$];
  pushed_t    pushed;
  pushed_t    pushed_history[2];

  // STIMULUS OF ONE CROSSING
  typedef struct packed {
    ulm_ctx_t                         ctx;
    logic [NUM_BINS-1:0][LECNT_W-1:0] le_count;
    logic [NUM_COINC-1:0]             coinc;
    logic [LECNT_W-1:0]               oot_count;
    logic [AUX_CHECK_NUM-1:0]         check;
    logic                             bad;        // one check bit inverted
  } xing_t;

  // per-run statistics
  int n_words;
  int n_events;
  int n_sbe_flips;
  int n_dbe_flips;
  int n_bad_inputs;
  int n_poison;
  int n_uncorr;
  int n_saturated;
  int n_presets;
  int n_parity_forced;

  function automatic ulm_event_t make_event(input ulm_ev_e code, input logic [NTAG_W-1:0] tag,
                                            input int b);
    ulm_event_t ev;
    ev.code = code;
    ev.tag  = tag;
    ev.a    = 32'(b);
    ev.b    = '0;
    return ev;
  endfunction

  bit sec_aux;

  // Apply one crossing to the model, in the order the unit does.
  task automatic model_crossing(input xing_t x, input bit spoil);
    int b;
    b = int'(x.ctx.bunch);
    if (!x.ctx.run || !sec_aux) return;

    if (x.ctx.restart && !x.ctx.discard) begin
      exp_word_t w;
      bit any_dbe;
      bit any_sbe;
      w.bunch = BUNCH_W'(b);
      w.tag   = prev_tag(x.ctx.tag);
      w.word  = m_raw[b];
      exp_words.push_back(w);
      pushed.words++;
      any_dbe = m_dbe[b][0] || m_dbe[b][1] || m_dbe[b][2];
      any_sbe = m_sbe[b][0] || m_sbe[b][1] || m_sbe[b][2];
      if (any_dbe || at_max(m_fields[b])) begin
        exp_events.push_back(make_event(EV_AUX_DBE, prev_tag(x.ctx.tag), b));
        pushed.events++;
        if (any_dbe) n_uncorr++;
      end else if (any_sbe) begin
        exp_events.push_back(make_event(EV_AUX_SBE, prev_tag(x.ctx.tag), b));
        pushed.events++;
      end
    end else if (!x.ctx.restart) begin
      if (m_dbe[b][0] || m_dbe[b][1] || m_dbe[b][2]) begin
        foreach (m_fields[b].bin[k]) m_fields[b].bin[k] = BIN_MAX;
        foreach (m_fields[b].coinc[j]) m_fields[b].coinc[j] = COINC_MAX;
        m_fields[b].oot = BIN_MAX;
        n_poison++;
      end else if (m_sbe[b][0] || m_sbe[b][1] || m_sbe[b][2]) begin
        exp_events.push_back(make_event(EV_AUX_SBE, x.ctx.tag, b));
        pushed.events++;
      end
    end

    for (int k = 0; k < NUM_BINS; k++) begin
      if (x.ctx.restart) m_fields[b].bin[k] = int'(x.le_count[k]);
      else
        m_fields[b].bin[k] = (m_fields[b].bin[k] + int'(x.le_count[k]) > BIN_MAX) ? BIN_MAX :
          m_fields[b].bin[k] + int'(x.le_count[k]);
    end
    for (int j = 0; j < NUM_COINC; j++) begin
      if (x.ctx.restart) m_fields[b].coinc[j] = int'(x.coinc[j]);
      else
        m_fields[b].coinc[j] = (m_fields[b].coinc[j] + int'(x.coinc[j]) > COINC_MAX) ?
          COINC_MAX : m_fields[b].coinc[j] + int'(x.coinc[j]);
    end
    if (x.ctx.restart) m_fields[b].oot = int'(x.oot_count);
    else
      m_fields[b].oot = (m_fields[b].oot + int'(x.oot_count) > BIN_MAX) ? BIN_MAX :
        m_fields[b].oot + int'(x.oot_count);

    m_raw[b] = encode(m_fields[b], spoil);
    for (int c = 0; c < NUM_CW; c++) begin
      m_sbe[b][c] = 1'b0;
      m_dbe[b][c] = spoil;
    end
  endtask

  task automatic take_back(input pushed_t back);
    repeat (back.words) void'(exp_words.pop_back());
    repeat (back.events) void'(exp_events.pop_back());
  endtask

  // RAM CORE ACCESS
  // Flips land at falling edges, one bit per call of the model's task.
  int   core_row;
  int   core_addr;
  raw_t core_mask;
  event core_now;

  /* verilator lint_off WIDTHTRUNC */
  for (genvar r = 0; r < RAM_ROWS; r++) begin : g_core_row
    always @(core_now) begin
      if (core_row == r) begin
        for (int i = 0; i < AUX_WORD_W; i++) begin
          if (core_mask[i])
            dut.u_ram.g_macro.g_row[r].g_col[0].g_k4.u_macro.u_core.flip(core_addr, i);
        end
      end
    end
  end
  /* verilator lint_on WIDTHTRUNC */

  typedef struct {
    int   bunch;
    raw_t mask;
  } flip_t;

  flip_t flip_queue[$];

  task automatic apply_flip();
    flip_t f;
    @(negedge clk);
    f = flip_queue.pop_front();
    core_row = f.bunch / MACRO_DEPTH;
    core_addr = f.bunch % MACRO_DEPTH;
    core_mask = f.mask;
    ->core_now;
  endtask

  // SEQUENCER STATE
  int                orbit_len;
  int                bunch;
  int                orbit_in_nibble;
  logic [NTAG_W-1:0] tag;
  logic [      31:0] orbit;
  bit                run;
  bit                restart;
  bit                discard;
  bit                nibble_open;
  bit                run_starting;
  bit                soft_reset_now;
  int                recent_bunch    [3];

  // A word may be changed when no crossing that touched it is still in the pipeline.
  function automatic bit word_safe(input int b);
    if (!sec_aux) return 1'b0;
    for (int i = 0; i < 3; i++) if (recent_bunch[i] == b) return 1'b0;
    return (b != bunch);
  endfunction

  task automatic flip_bits(input int b, input int c, input int count);
    flip_t f;
    int first;
    int second;
    if (!word_safe(b) || m_sbe[b][c] || m_dbe[b][c]) return;
    first = CW_LO[c] + $urandom_range(CW_BITS[c] - 1, 0);
    f.bunch = b;
    f.mask = '0;
    f.mask[first] = 1'b1;
    if (count == 2) begin
      second = CW_LO[c] + (first - CW_LO[c] + $urandom_range(CW_BITS[c] - 1, 1)) % CW_BITS[c];
      f.mask[second] = 1'b1;
      m_dbe[b][c] = 1'b1;
      n_dbe_flips++;
    end else begin
      m_sbe[b][c] = 1'b1;
      n_sbe_flips++;
    end
    m_raw[b] ^= f.mask;
    flip_queue.push_back(f);
  endtask

  // Overwrite a clean word with fields close to their maximum, so that the next additions
  // saturate.
  task automatic preset_near_max(input int b);
    flip_t   f;
    fields_t near;
    if (!word_safe(b)) return;
    for (int c = 0; c < NUM_CW; c++) if (m_sbe[b][c] || m_dbe[b][c]) return;
    foreach (near.bin[k]) near.bin[k] = BIN_MAX - $urandom_range(40, 0);
    foreach (near.coinc[j]) near.coinc[j] = COINC_MAX - $urandom_range(1, 0);
    near.oot = BIN_MAX - $urandom_range(200, 1);
    f.bunch = b;
    f.mask = m_raw[b] ^ encode(near, 1'b0);
    m_fields[b] = near;
    m_raw[b] = encode(near, 1'b0);
    flip_queue.push_back(f);
    n_presets++;
  endtask

  // DRIVER
  xing_t prev_xing;
  bit    prev_valid;
  bit    force_parity_now;  // invert a decoded-word parity bit in the next active crossing

  function automatic logic [AUX_CHECK_NUM-1:0] value_check(input xing_t x);
    logic [AUX_CHECK_NUM-1:0] check;
    for (int k = 0; k < NUM_BINS; k++) check[k] = ^x.le_count[k];
    check[NUM_BINS]   = ^x.coinc;
    check[NUM_BINS+1] = ^x.oot_count;
    return check;
  endfunction

  task automatic drive_crossing(input xing_t x, input bit soft_reset_pulse);
    int len;
    int r;
    r = $urandom_range(31, 0);
    if (r == 0) len = 11;
    else if (r == 1) len = $urandom_range(23, 13);
    else len = 12;

    for (int c = 0; c < len; c++) begin
      ctx_bus.phase      <= (c < FREE_PHASE) ? PHASE_W'(c) : PHASE_W'(FREE_PHASE);
      ctx_bus.xing       <= (c == 0);
      ctx_bus.soft_reset <= (c == 0) && soft_reset_pulse;
      if (c == 0) ctx_bus.ctx <= x.ctx;
      if (c == IN_PHASE && prev_valid) begin
        aux.valid     <= 1'b1;
        aux.ctx       <= prev_xing.ctx;
        aux.le_count  <= prev_xing.le_count;
        aux.coinc     <= prev_xing.coinc;
        aux.oot_count <= prev_xing.oot_count;
        aux.check     <= prev_xing.check;
      end else begin
        aux.valid <= 1'b0;
      end
      if (flip_queue.size() != 0) apply_flip();
      @(posedge clk);
    end
    prev_xing  = x;
    prev_valid = 1'b1;
  endtask

  task automatic random_values(inout xing_t x);
    int left;
    int bad_bit;
    left = (($urandom_range(9, 0) == 0) ? 128 : $urandom_range(128, 0));
    for (int k = 0; k < NUM_BINS; k++) begin
      int n;
      n = (k == NUM_BINS - 1) ? left : $urandom_range(left, 0);
      if ($urandom_range(3, 0) == 0) n = 0;
      x.le_count[k] = LECNT_W'(n);
      left -= n;
    end
    x.coinc = NUM_COINC'($urandom);
    x.oot_count = LECNT_W'($urandom_range(128, 0));
    x.check = value_check(x);
    x.bad = 1'b0;
    // The bit is drawn first, because Verilator evaluates the index of a compound assignment twice.
    bad_bit = $urandom_range(AUX_CHECK_NUM - 1, 0);
    if (sec_aux && run && ($urandom_range(1999, 0) == 0)) begin
      x.check[bad_bit] = !x.check[bad_bit];
      x.bad = 1'b1;
      n_bad_inputs++;
    end
  endtask

  task automatic open_nibble(input bit is_discard);
    tag++;
    restart = 1'b1;
    discard = is_discard;
    orbit_in_nibble = 0;
  endtask

  // One crossing of the sequencer: next context, flips, model, drive.
  task automatic step(input bit allow_flips);
    xing_t x;
    bit    sr;
    bit    spoil;
    sr = 1'b0;

    if (run_starting) begin
      run_starting = 1'b0;
    end else if (nibble_open) begin
      bunch = (bunch + 1) % orbit_len;
      if (bunch == 0) begin
        orbit++;
        orbit_in_nibble++;
        if (soft_reset_now) begin
          sr = 1'b1;
          soft_reset_now = 1'b0;
          open_nibble(1'b1);
        end else if (orbit_in_nibble == NIBBLE_ORBITS) begin
          open_nibble(1'b0);
        end else begin
          restart = 1'b0;
          discard = 1'b0;
        end
      end
    end

    x = '0;
    x.ctx.bunch = BUNCH_W'(bunch);
    x.ctx.orbit = orbit;
    x.ctx.tag = tag;
    x.ctx.restart = restart;
    x.ctx.discard = discard;
    x.ctx.run = run;
    random_values(x);

    if (allow_flips && run) begin
      int b;
      b = $urandom_range(orbit_len - 1, 0);
      if ($urandom_range(299, 0) == 0) flip_bits(b, $urandom_range(NUM_CW - 1, 0), 1);
      if ($urandom_range(599, 0) == 0) flip_bits(b, $urandom_range(NUM_CW - 1, 0), 2);
      if ($urandom_range(999, 0) == 0) preset_near_max(b);
      // every codeword of the last bunch while its readout is due
      if (restart && !discard && (bunch == orbit_len / 2)) begin
        int c;
        c = int'(tag) % NUM_CW;
        flip_bits(orbit_len - 1, c, (tag[0] ? 2 : 1));
      end
      // two codewords of one word corrected in the same read
      if (!restart && (orbit_in_nibble == 1) && (bunch == orbit_len / 2)) begin
        b = $urandom_range(orbit_len / 2 - 4, 0);
        flip_bits(b, 0, 1);
        flip_bits(b, 2, 1);
        preset_near_max($urandom_range(orbit_len / 2 - 4, 0));
      end
    end

    // a decoded-word parity failure in a normal crossing of the active stage
    spoil = x.bad;
    if (force_parity_now && prev_valid && !prev_xing.ctx.restart && prev_xing.ctx.run && sec_aux &&
        !sr) begin
      force_parity_now = 1'b0;
      force_decoded_parity(int'(prev_xing.ctx.bunch));
    end

    if (sr) begin
      take_back(pushed_history[0]);
      take_back(pushed_history[1]);
    end
    pushed = '{0, 0};
    model_crossing(x, spoil);
    pushed_history[1] = pushed_history[0];
    pushed_history[0] = pushed;
    recent_bunch[2]   = recent_bunch[1];
    recent_bunch[1]   = recent_bunch[0];
    recent_bunch[0]   = bunch;
    drive_crossing(x, sr);
  endtask

  // DECODED-WORD PARITY
  // The crossing modelled before this one is active during the next drive, and its add stage
  // reads the decoded parity bit in phase 5. Inverting the bit there must spoil the written word.
  int forced_bunch;
  bit forced_pending;
  logic [2:0] forced_parity;

  task automatic force_decoded_parity(input int b);
    forced_bunch   = b;
    forced_pending = 1'b1;
    n_parity_forced++;
    for (int c = 0; c < NUM_CW; c++) begin
      m_sbe[b][c] = 1'b0;
      m_dbe[b][c] = 1'b1;
    end
    m_raw[b] = m_raw[b] ^ {
      AUX_CHECK_W'(3), 72'(0), AUX_CHECK_W'(3), 80'(0), AUX_CHECK_W'(3), 80'(0)
    };
  endtask

  initial begin
    forced_pending = 1'b0;
    forever begin
      @(negedge clk);
      if (forced_pending && dut.act.valid && (int'(dut.act.bunch) == forced_bunch) &&
          (ctx_bus.phase == PHASE_W'(5))) begin
        forced_parity = dut.old_parity ^ 3'b010;
        force dut.old_parity = forced_parity;
        @(negedge clk);
        release dut.old_parity;
        forced_pending = 1'b0;
      end
    end
  end

  // Run from run start for a number of nibble boundaries, then stop at the orbit start after
  // the last restart orbit and drain.
  task automatic run_config(input int length, input int boundaries, input bit with_soft_resets,
                            input bit section_on);
    int boundaries_seen;
    bit soft_reset_done [8];
    soft_reset_done = '{default: 1'b0};
    orbit_len = length;
    sec_aux = section_on;
    cfg_bus.cfg.orbit_len = LEN_W'(length);
    cfg_bus.cfg.sec_aux = section_on;
    $display("config: L = %0d, %0d nibble boundaries, section %0s, input phase %0d", length,
             boundaries, section_on ? "on" : "off", IN_PHASE);

    run = 1'b1;
    nibble_open = 1'b1;
    bunch = 0;
    orbit++;
    open_nibble(1'b1);
    run_starting = 1'b1;
    boundaries_seen = 0;
    step(1'b1);
    while (1) begin
      if (with_soft_resets && (bunch == 0) && !soft_reset_done[boundaries_seen] &&
          (((boundaries_seen == 1) && (orbit_in_nibble == 2)) ||
           ((boundaries_seen == 3) && (orbit_in_nibble == 0) && !discard))) begin
        soft_reset_now = 1'b1;
        soft_reset_done[boundaries_seen] = 1'b1;
      end
      if (section_on && (boundaries_seen == 2) && (orbit_in_nibble == 1) && (bunch == 5))
        force_parity_now = 1'b1;
      step(1'b1);
      if (bunch == 0 && restart && !discard) boundaries_seen++;
      if (boundaries_seen == boundaries && orbit_in_nibble == 0 && bunch == orbit_len - 1) break;
    end

    run = 1'b0;
    nibble_open = 1'b0;
    restart = 1'b0;
    discard = 1'b0;
    bunch = 0;
    for (int i = 0; i < 4; i++) step(1'b0);
    prev_valid = 1'b0;
    for (int i = 0; i < 4; i++) step(1'b0);
    if (exp_words.size() != 0) fail($sformatf("%0d readout words missing", exp_words.size()));
    if (exp_events.size() != 0) fail($sformatf("%0d events missing", exp_events.size()));
    if (!stat.aux_idle) fail("auxiliary histogram not idle after the run");
    if (force_parity_now || forced_pending) fail("decoded-word parity was not forced");
  endtask

  // MONITOR
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (rdo.valid) begin
        if (exp_words.size() == 0) begin
          fail($sformatf("unexpected readout word, bunch %0d", rdo.bunch));
        end else begin
          exp_word_t e;
          e = exp_words.pop_front();
          if ((rdo.bunch !== e.bunch) || (rdo.tag !== e.tag) || (rdo.word !== e.word))
            fail($sformatf(
                 "readout word bunch %0d tag %0d, expected bunch %0d tag %0d, word xor %h",
                 rdo.bunch,
                 rdo.tag,
                 e.bunch,
                 e.tag,
                 raw_t'(rdo.word) ^ e.word
                 ));
          else if (at_max_word(e.word)) n_saturated++;
        end
        n_words++;
      end
      if (err.valid) begin
        if (exp_events.size() == 0) begin
          fail($sformatf(
               "unexpected event %s tag %0d a %h", err.ev.code.name(), err.ev.tag, err.ev.a));
        end else begin
          ulm_event_t e;
          e = exp_events.pop_front();
          if (err.ev !== e)
            fail($sformatf(
                 "event %s tag %0d a %h, expected %s tag %0d a %h",
                 err.ev.code.name(),
                 err.ev.tag,
                 err.ev.a,
                 e.code.name(),
                 e.tag,
                 e.a
                 ));
        end
        n_events++;
      end
    end
  end

  function automatic bit at_max_word(input ulm_aux_word_t w);
    bit hit;
    hit = (w.data2.oot == '1);
    for (int k = 0; k < 4; k++) if ((w.data0[k] == '1) || (w.data1[k] == '1)) hit = 1'b1;
    for (int j = 0; j < NUM_COINC; j++) if (w.data2.coinc[j] == '1) hit = 1'b1;
    return hit;
  endfunction

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (IN_PHASE < 0 || IN_PHASE > NUM_PHASES - 2) $fatal(1, "IN_PHASE must be 0..10");

    rst_n = 1'b0;
    errors = 0;
    {n_words, n_events, n_sbe_flips, n_dbe_flips, n_bad_inputs} = '0;
    {n_poison, n_uncorr, n_saturated, n_presets, n_parity_forced} = '0;
    ctx_bus.phase = '0;
    ctx_bus.xing = 1'b0;
    ctx_bus.ctx = '0;
    ctx_bus.soft_reset = 1'b0;
    cfg_bus.cfg = '0;
    cfg_bus.ctrl = '0;
    aux.valid = 1'b0;
    aux.ctx = '0;
    aux.le_count = '0;
    aux.coinc = '0;
    aux.oot_count = '0;
    aux.check = '0;
    bist.cmd = '0;
    tag = '0;
    orbit = '0;
    run = 1'b0;
    nibble_open = 1'b0;
    run_starting = 1'b0;
    prev_valid = 1'b0;
    soft_reset_now = 1'b0;
    force_parity_now = 1'b0;
    sec_aux = 1'b0;
    pushed_history = '{'{0, 0}, '{0, 0}};
    recent_bunch = '{-1, -1, -1};
    for (int b = 0; b < NUM_SLOTS; b++) begin
      for (int c = 0; c < NUM_CW; c++) begin
        m_sbe[b][c] = 1'b0;
        m_dbe[b][c] = 1'b0;
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (NUM_SLOTS >= MAX_SLOTS) begin
      run_config(MAX_SLOTS, 3, 1'b0, 1'b1);
    end else begin
      run_config(MIN_ORBIT, 6, 1'b1, 1'b1);
      run_config(NUM_SLOTS, 2, 1'b0, 1'b0);
      run_config(NUM_SLOTS, 4, 1'b0, 1'b1);
      run_config(NUM_SLOTS - 57, 3, 1'b1, 1'b1);
    end

    $display("words %0d, events %0d, flips %0d single %0d double, bad inputs %0d", n_words,
             n_events, n_sbe_flips, n_dbe_flips, n_bad_inputs);
    $display("poisoned %0d, uncorrectable %0d, at maximum %0d, presets %0d, parity forced %0d",
             n_poison, n_uncorr, n_saturated, n_presets, n_parity_forced);
    if ((n_sbe_flips == 0) || (n_dbe_flips == 0) || (n_poison == 0) || (n_saturated == 0) ||
        (n_uncorr == 0) || (n_parity_forced == 0))
      fail("a fault case was not reached");
    if ((NUM_SLOTS < MAX_SLOTS) && (n_bad_inputs == 0)) fail("no input parity failure");
    if (errors == 0) $display("RESULT: PASS %s", test_name);
    else $display("RESULT: FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
