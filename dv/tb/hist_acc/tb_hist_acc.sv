// Unit testbench of the histogram accumulator against a per-word count model.
module tb_hist_acc #(
    // Phase (0..10) of the group count pulse. The pulse carries the crossing
    // before the one in progress, as the group reducer delivers it.
    parameter int IN_PHASE = 4
);
  import ulm_pkg::*;

  localparam int MACRO_DEPTH = 256;
  localparam int SLOT_ROWS = (PORTS_PER_BANK * NUM_SLOTS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int HS_MAX = (1 << HS_W) - 1;
  localparam int ZC_MAX = (1 << ZC_W) - 1;
  localparam int NIBBLE_SIZE = 8;
  localparam int N = 1 << NIBBLE_SIZE;
  localparam longint MAX_CYCLES = 64'd60_000_000;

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
  ulm_grp_if grp ();
  ulm_rdo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_bist_if #(.NUM_RAMS(NUM_BANKS)) bist ();

  ulm_hist_acc dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (grp),
      .rdo  (rdo),
      .err  (err),
      .stat (stat),
      .bist (bist)
  );

  // ERRORS AND WATCHDOG
  int errors;
  longint cycles;
  string test_name = "tb_hist_acc";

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

  // COUNT MODEL
  int m_zc[NUM_SLOTS][NUM_PORTS][GROUPS_PER_PORT];
  int m_hs[NUM_SLOTS][NUM_PORTS][GROUPS_PER_PORT];
  int m_hit_crossings[NUM_SLOTS][NUM_PORTS][GROUPS_PER_PORT];
  bit m_sbe[NUM_SLOTS][NUM_PORTS];  // one bit flipped since the last write
  bit m_dbe[NUM_SLOTS][NUM_PORTS];  // two bits flipped since the last write
  bit m_exact[NUM_SLOTS];  // counted from the restart of this nibble

  typedef struct packed {
    logic [BUNCH_W-1:0]           bunch;
    logic [$clog2(NUM_PORTS)-1:0] port;
    ulm_hdata_t                   word;
    ulm_ecc_e                     ecc;
  } exp_word_t;

  typedef struct packed {
    logic [NTAG_W-1:0]    tag;
    logic [NUM_PORTS-1:0] port_flags;
    logic                 nib_bad;
  } exp_start_t;

  typedef struct {
    int words;
    int events;
    int starts;
    int dones;
  } pushed_t;

  pushed_t    pushed;  // expected results of the crossing being modelled
  pushed_t    pushed_history                                                [2];
  bit         readout_nib_bad;  // the nibble being read out was flagged bad

  exp_word_t  exp_words                                                     [$];
  exp_start_t exp_starts                                                    [$];
  ulm_event_t exp_events                                                    [$];
  int         exp_dones;

  // stimulus of one crossing
  typedef struct packed {
    ulm_ctx_t                            ctx;
    logic [NUM_GROUPS-1:0][HITCNT_W-1:0] hits;
    logic [NUM_GROUPS-1:0]               zero;
    logic [NUM_PORTS-1:0]                port_err;
  } xing_t;

  // SEQUENCER STATE
  int                   orbit_len;
  int                   bunch;
  int                   orbit_in_nibble;
  logic [   NTAG_W-1:0] tag;
  logic [         31:0] orbit;
  bit                   run;
  bit                   restart;
  bit                   discard;
  bit                   nib_bad;
  bit                   nibble_open;  // a nibble is being counted
  bit                   run_starting;  // the next crossing is the first of a run
  logic [NUM_PORTS-1:0] flag_acc;
  bit                   last_nib_bad;
  int                   jump_orbit;
  int                   jump_bunch;
  int                   bad_orbit;
  bit                   last_slot_flipped;  // once per run, so the next nibble is compared
  int                   recent_bunch                                                       [3];

  // per-run statistics
  int                   n_readouts;
  int                   n_words;
  int                   n_sbe_flips;
  int                   n_dbe_flips;
  int                   n_uncorr;
  int                   n_poison;
  int                   n_jumps;
  int                   n_long;
  int                   n_short;

  function automatic ulm_event_t make_event(input ulm_ev_e code, input logic [NTAG_W-1:0] ev_tag,
                                            input logic [BUNCH_W-1:0] b, input logic [2:0] p);
    ulm_event_t ev;
    ev.code = code;
    ev.tag = ev_tag;
    ev.a = 32'({p, b});
    ev.b = '0;
    return ev;
  endfunction

  // Apply one run crossing to the model, in the order the accumulator does.
  task automatic model_crossing(input xing_t x);
    int b;
    b = int'(x.ctx.bunch);
    if (!x.ctx.run) return;

    // nibble flags
    if (x.ctx.restart && !x.ctx.discard && (b == 0)) begin
      exp_starts.push_back('{tag: prev_tag(x.ctx.tag), port_flags: flag_acc,
                           nib_bad: last_nib_bad});
      readout_nib_bad = last_nib_bad;
      pushed.starts++;
    end
    if (x.ctx.restart && (b == 0)) flag_acc = x.port_err;
    else flag_acc |= x.port_err;
    last_nib_bad = x.ctx.nib_bad;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (x.ctx.restart && !x.ctx.discard) begin
        exp_word_t w;
        bit poisoned;
        poisoned = 1'b0;
        w.bunch  = BUNCH_W'(b);
        w.port   = 3'(p);
        for (int j = 0; j < GROUPS_PER_PORT; j++) begin
          w.word[j].zc = ZC_W'(m_zc[b][p][j]);
          w.word[j].hs = HS_W'(m_hs[b][p][j]);
          if (m_zc[b][p][j] == ZC_MAX) poisoned = 1'b1;
          if (m_exact[b] && !readout_nib_bad && !poisoned && !m_dbe[b][p] &&
              (m_zc[b][p][j] + m_hit_crossings[b][p][j] != N))
            fail($sformatf(
                 "model: bunch %0d port %0d group %0d counts %0d + %0d",
                 b,
                 p,
                 j,
                 m_zc[b][p][j],
                 m_hit_crossings[b][p][j]
                 ));
        end
        if (m_dbe[b][p]) begin
          w.ecc = ECC_UNCORR;
          $display("expect an uncorrectable word at bunch %0d port %0d", b, p);
        end else if (poisoned) w.ecc = ECC_POISON;
        else if (m_sbe[b][p]) w.ecc = ECC_CORR;
        else w.ecc = ECC_OK;
        exp_words.push_back(w);
        pushed.words++;
        if (w.ecc == ECC_CORR)
          exp_events.push_back(make_event(EV_HIST_SBE, prev_tag(x.ctx.tag), BUNCH_W'(b), 3'(p)));
        else if (w.ecc != ECC_OK)
          exp_events.push_back(make_event(EV_HIST_DBE, prev_tag(x.ctx.tag), BUNCH_W'(b), 3'(p)));
        if (w.ecc != ECC_OK) pushed.events++;
        if (w.ecc == ECC_UNCORR) n_uncorr++;
      end else if (!x.ctx.restart) begin
        if (m_dbe[b][p]) begin
          exp_events.push_back(make_event(EV_HIST_POISON, x.ctx.tag, BUNCH_W'(b), 3'(p)));
          pushed.events++;
          for (int j = 0; j < GROUPS_PER_PORT; j++) begin
            m_zc[b][p][j] = ZC_MAX;
            m_hs[b][p][j] = HS_MAX;
          end
          n_poison++;
        end else if (m_sbe[b][p]) begin
          exp_events.push_back(make_event(EV_HIST_SBE, x.ctx.tag, BUNCH_W'(b), 3'(p)));
          pushed.events++;
        end
      end

      for (int j = 0; j < GROUPS_PER_PORT; j++) begin
        int g;
        g = GROUPS_PER_PORT * p + j;
        if (x.ctx.restart) begin
          m_zc[b][p][j] = int'(x.zero[g]);
          m_hs[b][p][j] = int'(x.hits[g]);
          m_hit_crossings[b][p][j] = int'(!x.zero[g]);
        end else begin
          m_zc[b][p][j] = (m_zc[b][p][j] + int'(x.zero[g]) > ZC_MAX) ? ZC_MAX :
              m_zc[b][p][j] + int'(x.zero[g]);
          m_hs[b][p][j] = (m_hs[b][p][j] + int'(x.hits[g]) > HS_MAX) ? HS_MAX :
              m_hs[b][p][j] + int'(x.hits[g]);
          m_hit_crossings[b][p][j] += int'(!x.zero[g]);
        end
      end
      m_sbe[b][p] = 1'b0;
      m_dbe[b][p] = 1'b0;
    end
    if (x.ctx.restart) m_exact[b] = 1'b1;
    if (x.ctx.restart && !x.ctx.discard && (b == orbit_len - 1)) begin
      exp_dones++;
      pushed.dones++;
    end
  endtask

  // A soft reset drops the two crossings still in the pipeline, so their expected
  // results are taken back.
  task automatic take_back(input pushed_t back);
    repeat (back.words) void'(exp_words.pop_back());
    repeat (back.events) void'(exp_events.pop_back());
    repeat (back.starts) void'(exp_starts.pop_back());
    exp_dones -= back.dones;
  endtask

  // BIT FLIPS
  int flip_bank;
  int flip_row;
  logic [$clog2(MACRO_DEPTH)-1:0] flip_addr;
  int flip_bits[2];
  event flip_now;

  // With many rows per bank the arguments of the model's flip task are narrowed
  // at elaboration, and the truncation is reported.
  /* verilator lint_off WIDTHTRUNC */
  for (genvar bk = 0; bk < NUM_BANKS; bk++) begin : g_flip_bank
    for (genvar r = 0; r < SLOT_ROWS; r++) begin : g_flip_row
      always @(flip_now) begin
        if (flip_bank == bk && flip_row == r) begin
          foreach (flip_bits[i]) begin
            if (flip_bits[i] >= 0)
              dut.g_bank[bk].u_bank.u_ram.g_macro.g_row[r].g_col[0].g_k2.u_macro.u_core.flip(
                  flip_addr, flip_bits[i]);
          end
        end
      end
    end
  end
  /* verilator lint_on WIDTHTRUNC */

  typedef struct {
    int bank;
    int row;
    int addr;
    int bits[2];
  } flip_t;

  flip_t flip_queue[$];

  task automatic flip_word(input int b, input int p, input int first, input int second);
    flip_t f;
    int word_addr;
    word_addr = PORTS_PER_BANK * b + (p % PORTS_PER_BANK);
    f.bank = p / PORTS_PER_BANK;
    f.row = word_addr / MACRO_DEPTH;
    f.addr = word_addr % MACRO_DEPTH;
    f.bits[0] = first;
    f.bits[1] = second;
    flip_queue.push_back(f);
  endtask

  // Flips land at falling edges, one per cycle, so that every flip block has
  // seen the previous trigger.
  task automatic apply_flip();
    flip_t f;
    @(negedge clk);
    f = flip_queue.pop_front();
    flip_bank = f.bank;
    flip_row = f.row;
    flip_addr = $clog2(MACRO_DEPTH)'(f.addr);
    flip_bits = f.bits;
    ->flip_now;
  endtask

  // A word may be flipped when no crossing that touched it is still in the pipeline.
  function automatic bit flip_safe(input int b, input int p);
    if (p < 0 || p >= NUM_PORTS || m_sbe[b][p] || m_dbe[b][p]) return 1'b0;
    for (int i = 0; i < 3; i++) if (recent_bunch[i] == b) return 1'b0;
    return (b != bunch);
  endfunction

  task automatic flip_single(input int b, input int p);
    if (!flip_safe(b, p)) return;
    flip_word(b, p, $urandom_range(HWORD_W - 1, 0), -1);
    m_sbe[b][p] = 1'b1;
    n_sbe_flips++;
  endtask

  task automatic flip_double(input int b, input int p);
    int first;
    int second;
    if (!flip_safe(b, p)) return;
    first  = $urandom_range(HWORD_W - 1, 0);
    second = (first + $urandom_range(HWORD_W - 1, 1)) % HWORD_W;
    flip_word(b, p, first, second);
    m_dbe[b][p] = 1'b1;
    n_dbe_flips++;
  endtask

  // DRIVER
  xing_t prev_xing;
  bit    prev_valid;
  bit    soft_reset_now;

  function automatic logic [NUM_GROUPS-1:0] count_check(
      input logic [NUM_GROUPS-1:0][HITCNT_W-1:0] hits, input logic [NUM_GROUPS-1:0] zero);
    logic [NUM_GROUPS-1:0] check;
    for (int g = 0; g < NUM_GROUPS; g++) check[g] = ^{hits[g], zero[g]};
    return check;
  endfunction

  task automatic drive_crossing(input xing_t x, input bit soft_reset_pulse);
    int len;
    int r;
    r = $urandom_range(31, 0);
    if (r == 0) begin
      len = 11;
      n_short++;
    end else if (r == 1) begin
      len = $urandom_range(23, 13);
      n_long++;
    end else begin
      len = 12;
    end

    for (int c = 0; c < len; c++) begin
      ctx_bus.phase      <= (c < FREE_PHASE) ? PHASE_W'(c) : PHASE_W'(FREE_PHASE);
      ctx_bus.xing       <= (c == 0);
      ctx_bus.soft_reset <= (c == 0) && soft_reset_pulse;
      if (c == 0) ctx_bus.ctx <= x.ctx;
      if (c == IN_PHASE && prev_valid) begin
        grp.valid    <= 1'b1;
        grp.ctx      <= prev_xing.ctx;
        grp.hits     <= prev_xing.hits;
        grp.zero     <= prev_xing.zero;
        grp.check    <= count_check(prev_xing.hits, prev_xing.zero);
        grp.port_err <= prev_xing.port_err;
      end else begin
        grp.valid <= 1'b0;
      end
      if (flip_queue.size() != 0) apply_flip();
      @(posedge clk);
    end
    prev_xing  = x;
    prev_valid = 1'b1;
  endtask

  // One crossing of the sequencer: next context, model, optional flips, drive.
  task automatic step(input bit allow_flips);
    xing_t x;
    int    b;
    bit    sr;
    sr = 1'b0;

    // next bunch
    if (run_starting) begin
      run_starting = 1'b0;
    end else if (nibble_open) begin
      int next_bunch;
      next_bunch = (bunch + 1) % orbit_len;
      if (!restart && (orbit_in_nibble == jump_orbit) && (bunch == jump_bunch) &&
          (next_bunch != 0)) begin
        next_bunch = $urandom_range(orbit_len - 1, 1);
        nib_bad = 1'b1;
        n_jumps++;
      end
      bunch = next_bunch;
      if (!restart && (orbit_in_nibble == bad_orbit) && (bunch == orbit_len / 3)) nib_bad = 1'b1;
      if (bunch == 0) begin
        orbit++;
        orbit_in_nibble++;
        if (soft_reset_now) begin
          sr = 1'b1;
          soft_reset_now = 1'b0;
          open_nibble(1'b1);
        end else if (orbit_in_nibble == N) begin
          open_nibble(1'b0);
        end else begin
          restart = 1'b0;
          discard = 1'b0;
        end
      end
    end

    x.ctx.bunch = BUNCH_W'(bunch);
    x.ctx.orbit = orbit;
    x.ctx.tag = tag;
    x.ctx.restart = restart;
    x.ctx.discard = discard;
    x.ctx.run = run;
    x.ctx.nib_bad = nib_bad;
    x.port_err = '0;
    if ($urandom_range(20000, 0) == 0) x.port_err[$urandom_range(NUM_PORTS-1, 0)] = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (x.port_err[g/GROUPS_PER_PORT] || ($urandom_range(99, 0) < 35)) x.hits[g] = '0;
      else x.hits[g] = HITCNT_W'($urandom_range(16, 1));
      x.zero[g] = (x.hits[g] == '0);
    end

    // flips before the model takes this crossing
    if (allow_flips && run) begin
      b = $urandom_range(orbit_len - 1, 0);
      if ($urandom_range(1499, 0) == 0) flip_single(b, $urandom_range(NUM_PORTS - 1, 0));
      if ($urandom_range(7999, 0) == 0) flip_double(b, $urandom_range(NUM_PORTS - 1, 0));
      // the last slot's word while its restart is due
      if (restart && !discard && (orbit_len == MAX_SLOTS) && (bunch == orbit_len / 2) &&
          !last_slot_flipped) begin
        flip_double(MAX_SLOTS - 1, NUM_PORTS / 2 - 1);
        last_slot_flipped = 1'b1;
      end
      // words whose next touch is their restart
      if (!restart && (orbit_in_nibble == N - 1) && (bunch == orbit_len / 2)) begin
        flip_double($urandom_range(orbit_len / 2 - 4, 0), $urandom_range(NUM_PORTS - 1, 0));
        flip_single($urandom_range(orbit_len / 2 - 4, 0), $urandom_range(NUM_PORTS - 1, 0));
      end
    end

    if (sr) begin
      take_back(pushed_history[0]);
      take_back(pushed_history[1]);
    end
    pushed = '{0, 0, 0, 0};
    model_crossing(x);
    pushed_history[1] = pushed_history[0];
    pushed_history[0] = pushed;
    recent_bunch[2]   = recent_bunch[1];
    recent_bunch[1]   = recent_bunch[0];
    recent_bunch[0]   = bunch;
    drive_crossing(x, sr);
  endtask

  task automatic open_nibble(input bit is_discard);
    tag++;
    restart = 1'b1;
    discard = is_discard;
    nib_bad = 1'b0;
    orbit_in_nibble = 0;
    // one jump in about half of the nibbles, never in the restart orbit
    if ($urandom_range(1, 0) == 1) begin
      jump_orbit = $urandom_range(N - 1, 1);
      jump_bunch = $urandom_range(orbit_len - 2, 0);
    end else begin
      jump_orbit = -1;
    end
    // a strobe slip flags the nibble without moving the count
    bad_orbit = ($urandom_range(3, 0) == 0) ? $urandom_range(N - 1, 1) : -1;
  endtask

  // Run a configuration from run start for a number of nibble boundaries, then
  // stop at the orbit start after the last restart orbit.
  task automatic run_config(input int length, input int boundaries, input bit with_soft_resets);
    int boundaries_seen;
    bit soft_reset_done [8];
    soft_reset_done = '{default: 1'b0};
    orbit_len = length;
    cfg_bus.cfg.orbit_len = LEN_W'(length);
    $display("config: L = %0d, N = %0d, %0d nibble boundaries, input phase %0d", length, N,
             boundaries, IN_PHASE);

    // run start at an orbit start
    run = 1'b1;
    nibble_open = 1'b1;
    bunch = 0;
    orbit++;
    open_nibble(1'b1);
    run_starting = 1'b1;
    last_slot_flipped = 1'b0;
    flag_acc = '0;
    boundaries_seen = 0;
    step(1'b1);
    while (1) begin
      // soft resets in mid-nibble and right after a restart orbit
      if (with_soft_resets && (bunch == 0) && !soft_reset_done[boundaries_seen] &&
          (((boundaries_seen == 1) && (orbit_in_nibble == N / 4)) ||
           ((boundaries_seen == 3) && (orbit_in_nibble == 0) && !discard))) begin
        soft_reset_now = 1'b1;
        soft_reset_done[boundaries_seen] = 1'b1;
      end
      step(1'b1);
      if (bunch == 0 && restart && !discard) boundaries_seen++;
      if (boundaries_seen == boundaries && orbit_in_nibble == 0 && bunch == orbit_len - 1) break;
    end

    // stop at the next orbit start and drain
    run = 1'b0;
    nibble_open = 1'b0;
    restart = 1'b0;
    discard = 1'b0;
    bunch = 0;
    for (int i = 0; i < 8; i++) step(1'b0);
    prev_valid = 1'b0;
    for (int i = 0; i < 4; i++) step(1'b0);
    if (exp_words.size() != 0) fail($sformatf("%0d readout words missing", exp_words.size()));
    if (exp_starts.size() != 0) fail($sformatf("%0d readout starts missing", exp_starts.size()));
    if (exp_events.size() != 0) fail($sformatf("%0d events missing", exp_events.size()));
    if (exp_dones != 0) fail($sformatf("%0d readout done pulses missing", exp_dones));
    if (!stat.acc_idle) fail("accumulator not idle after the run");
  endtask

  // READOUT MONITOR
  int words_in_readout;
  bit readout_open;

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (rdo.start) begin
        if (exp_starts.size() == 0) begin
          fail("unexpected rdo.start");
        end else begin
          exp_start_t e;
          e = exp_starts.pop_front();
          if ((rdo.tag !== e.tag) || (rdo.port_flags !== e.port_flags) || (rdo.nib_bad !== e.nib_bad))
            fail($sformatf(
                 "rdo.start tag %0d flags %h nib_bad %0d, expected %0d %h %0d",
                 rdo.tag,
                 rdo.port_flags,
                 rdo.nib_bad,
                 e.tag,
                 e.port_flags,
                 e.nib_bad
                 ));
        end
        readout_open = 1'b1;
        words_in_readout = 0;
        n_readouts++;
      end
      if (rdo.valid) begin
        if (!readout_open) fail("readout word outside a readout");
        if (exp_words.size() == 0) begin
          fail("unexpected readout word");
        end else begin
          exp_word_t e;
          e = exp_words.pop_front();
          if ((rdo.bunch !== e.bunch) || (rdo.port !== e.port) || (rdo.ecc !== e.ecc) ||
              ((e.ecc != ECC_UNCORR) && (rdo.word !== e.word)))
            fail($sformatf(
                 "readout word bunch %0d port %0d ecc %0d, expected %0d %0d %0d",
                 rdo.bunch,
                 rdo.port,
                 rdo.ecc,
                 e.bunch,
                 e.port,
                 e.ecc
                 ));
        end
        words_in_readout++;
        n_words++;
      end
      if (rdo.done) begin
        if (exp_dones == 0) fail("unexpected rdo.done");
        else exp_dones--;
        if (words_in_readout != NUM_PORTS * orbit_len)
          fail($sformatf(
               "readout of %0d words, expected %0d", words_in_readout, NUM_PORTS * orbit_len));
        readout_open = 1'b0;
      end
      if (err.valid) begin
        if (exp_events.size() == 0) begin
          fail($sformatf("unexpected event %s a %h", err.ev.code.name(), err.ev.a));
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
      end
    end
  end

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (IN_PHASE < 0 || IN_PHASE > NUM_PHASES - 2) $fatal(1, "IN_PHASE must be 0..10");

    rst_n = 1'b0;
    errors = 0;
    exp_dones = 0;
    {n_readouts, n_words, n_sbe_flips, n_dbe_flips, n_uncorr, n_poison} = '0;
    {n_jumps, n_long, n_short} = '0;
    ctx_bus.phase = '0;
    ctx_bus.xing = 1'b0;
    ctx_bus.ctx = '0;
    ctx_bus.soft_reset = 1'b0;
    cfg_bus.cfg = '0;
    cfg_bus.cfg.nibble_size = NSIZE_W'(NIBBLE_SIZE);
    cfg_bus.ctrl = '0;
    grp.valid = 1'b0;
    grp.ctx = '0;
    grp.hits = '0;
    grp.zero = '0;
    grp.check = '0;
    grp.port_err = '0;
    bist.cmd = '0;
    tag = '0;
    orbit = '0;
    run = 1'b0;
    nibble_open = 1'b0;
    run_starting = 1'b0;
    prev_valid = 1'b0;
    soft_reset_now = 1'b0;
    readout_nib_bad = 1'b0;
    readout_open = 1'b0;
    pushed_history = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
    recent_bunch = '{-1, -1, -1};
    for (int b = 0; b < NUM_SLOTS; b++) begin
      m_exact[b] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        m_sbe[b][p] = 1'b0;
        m_dbe[b][p] = 1'b0;
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (NUM_SLOTS >= MAX_SLOTS) begin
      run_config(MAX_SLOTS, 2, 1'b0);
    end else begin
      run_config(MIN_ORBIT, 5, 1'b1);
      run_config(NUM_SLOTS, 2, 1'b0);
    end

    $display(
        "readouts %0d, words %0d, flips %0d single %0d double, uncorrectable %0d, poisoned %0d",
        n_readouts, n_words, n_sbe_flips, n_dbe_flips, n_uncorr, n_poison);
    $display("jumps %0d, crossings of 11 cycles %0d, longer crossings %0d, cycles %0d", n_jumps,
             n_short, n_long, cycles);
    if (errors == 0) $display("RESULT: PASS %s", test_name);
    else $display("RESULT: FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
