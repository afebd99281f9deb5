// Unit testbench of the background counters against a model of both banks.
module tb_bkg_count;
  import ulm_pkg::*;

  localparam int NIBBLE_ORBITS = 3;  // the unit does not see the nibble size
  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int SEND_PHASE = 6;
  localparam int FLIP_PHASE = 7;
  localparam int COMPARE_PHASE = 9;
  localparam longint MAX_CYCLES = 64'd5_000_000;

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
  ulm_bkg_if bkg ();
  ulm_brdo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();

  ulm_bkg_count dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (bkg),
      .rdo  (rdo),
      .err  (err),
      .stat (stat)
  );

  // ERRORS AND WATCHDOG
  int errors;
  longint cycles;

  initial cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) begin
      $display("RESULT: FAIL tb_bkg_count (watchdog after %0d cycles)", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  // BANK MODEL
  // Each sum is kept with the parity bit the unit holds, so that a flipped bit is modelled exactly.
  logic [BKG_W-1:0] m_sum   [2][NUM_GROUPS];
  logic             m_parity[2][NUM_GROUPS];
  bit               m_known [2][NUM_GROUPS];  // written since reset

  function automatic bit sum_ok(input int b, input int g);
    return m_known[b][g] && ((^m_sum[b][g]) == m_parity[b][g]);
  endfunction

  typedef struct {
    bit                                  valid;
    logic [NTAG_W-1:0]                   tag;
    logic [NTAG_W-1:0]                   prev_tag;
    bit                                  first;
    bit                                  send;
    logic [NUM_GROUPS-1:0][HITCNT_W-1:0] oot;
    logic [NUM_GROUPS-1:0]               check;
  } crossing_t;

  bit                m_seen;
  logic [NTAG_W-1:0] m_last_tag;
  bit                m_drop;
  crossing_t         m_pending;  // taken, added in the next crossing
  bit                h_active;
  bit                h_send;
  bit                h_bank;
  logic [NTAG_W-1:0] h_tag;
  int                h_group;

  // EXPECTED OUTPUTS
  typedef struct packed {
    logic [NTAG_W-1:0]  tag;
    logic [GROUP_W-1:0] group;
    logic [BKG_W-1:0]   sum;
    logic               parity;
  } sent_t;

  sent_t      exp_sums  [$];
  ulm_event_t exp_events[$];

  function automatic ulm_event_t parity_event(input logic [NTAG_W-1:0] tag, input int field,
                                              input int group);
    ulm_event_t ev;
    ev.code = EV_PARITY;
    ev.tag  = tag;
    ev.a    = {UNIT_BKG, 4'(field), 24'(group)};
    ev.b    = '0;
    return ev;
  endfunction

  // statistics
  int n_sent;
  int n_sent_poison;
  int n_cleared;
  int n_first;
  int n_first_discard;
  int n_dropped;
  int n_soft_resets;
  int n_nibble_starts;
  int n_check_flips;
  int n_sum_flips      [2];
  int n_add_fail_sum   [2];
  int n_add_fail_count;
  int n_add_multi;
  int n_handover_fail  [2];
  int n_saturated;
  int n_presets;
  int n_compares;

  bit sec_bkg;

  // One crossing time of the model, in the order of the unit: the crossing taken in the previous
  // crossing is added in phase 2, one group is handed over in phase 5, and the arriving crossing
  // is taken.
  task automatic model_add(input crossing_t x);
    bit          bank;
    logic [31:0] fails;
    int          lowest;
    bank = x.tag[0];
    if (x.first) begin
      n_first++;
      if (!x.send) n_first_discard++;
      h_active = 1'b1;
      h_send   = x.send;
      h_bank   = !bank;
      h_tag    = x.prev_tag;
      h_group  = 0;
    end
    fails  = '0;
    lowest = -1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [BKG_W:0] total;
      bit count_bad;
      bit sum_bad;
      count_bad = ^{x.oot[g], x.check[g]};
      sum_bad   = !x.first && !sum_ok(bank, g);
      if (!x.first && !m_known[bank][g]) fail($sformatf("addition to group %0d of bank %0d never written", g, bank));
      if (count_bad) n_add_fail_count++;
      if (sum_bad) n_add_fail_sum[bank]++;
      total = (x.first ? '0 : {1'b0, m_sum[bank][g]}) + (BKG_W + 1)'(x.oot[g]);
      if (count_bad || sum_bad) begin
        fails[g] = 1'b1;
        if (lowest < 0) lowest = g;
        m_sum[bank][g] = BKG_POISON;
      end else if (total[BKG_W] || (total[BKG_W-1:0] == BKG_POISON)) begin
        if (!x.first && (m_sum[bank][g] != BKG_POISON)) n_saturated++;
        m_sum[bank][g] = BKG_POISON;
      end else begin
        m_sum[bank][g] = total[BKG_W-1:0];
      end
      m_parity[bank][g] = ^m_sum[bank][g];
      m_known[bank][g]  = 1'b1;
    end
    if (lowest >= 0) exp_events.push_back(parity_event(x.tag, 1, lowest));
    if ($countones(fails) > 1) n_add_multi++;
  endtask

  task automatic model_handover_step();
    int g;
    int b;
    g = h_group;
    b = int'(h_bank);
    if (h_send) begin
      sent_t s;
      if (!m_known[b][g]) fail($sformatf("hand-over of group %0d of bank %0d never written", g, b));
      s.tag   = h_tag;
      s.group = GROUP_W'(g);
      if (sum_ok(b, g)) begin
        s.sum    = m_sum[b][g];
        s.parity = m_parity[b][g];
        if (m_sum[b][g] == BKG_POISON) n_sent_poison++;
      end else begin
        s.sum    = BKG_POISON;
        s.parity = ^BKG_POISON;
        exp_events.push_back(parity_event(h_tag, 2, g));
        n_handover_fail[b]++;
      end
      exp_sums.push_back(s);
      n_sent++;
    end else begin
      n_cleared++;
    end
    m_sum[b][g]    = '0;
    m_parity[b][g] = 1'b0;
    m_known[b][g]  = 1'b1;
    h_group++;
    if (h_group == NUM_GROUPS) h_active = 1'b0;
  endtask

  task automatic model_arrival(input ulm_ctx_t x, input logic [NUM_GROUPS-1:0][HITCNT_W-1:0] oot,
                               input logic [NUM_GROUPS-1:0] check);
    crossing_t c;
    if (!x.run) return;
    if (m_drop && !x.discard) begin
      n_dropped++;
      return;
    end
    if (x.discard) m_drop = 1'b0;
    c.valid    = 1'b1;
    c.tag      = x.tag;
    c.prev_tag = m_last_tag;
    c.first    = !m_seen || (x.tag != m_last_tag);
    c.send     = m_seen && !x.discard;
    c.oot      = oot;
    c.check    = check;
    m_seen     = 1'b1;
    m_last_tag = x.tag;
    if (sec_bkg) m_pending = c;
  endtask

  // SUM FLIPS
  // A bit of a sum or its parity is flipped after the writes of a crossing and before the
  // comparison, and the model flips the same bit.
  typedef struct {
    bit valid;
    int bank;
    int group;
    int bit_index;  // BKG_W is the parity bit
    bit preset;     // write a value close to the maximum, with good parity
    logic [BKG_W-1:0] value;
  } flip_t;

  flip_t flip_now;

  // A preset goes to the bank of the running nibble, so that its next additions saturate. Half
  // of the other flips go to a group of a hand-over not yet sent.
  task automatic plan_flip(input bit preset, input int bank);
    int b;
    int g;
    b = (bank >= 0) ? bank : $urandom_range(1, 0);
    g = $urandom_range(NUM_GROUPS - 1, 0);
    if (!preset && (bank < 0) && h_active && h_send && ($urandom_range(1, 0) == 0)) begin
      b = int'(h_bank);
      g = $urandom_range(NUM_GROUPS - 1, h_group);
    end
    if (!sum_ok(b, g) || flip_now.valid) return;
    flip_now.valid = 1'b1;
    flip_now.bank  = b;
    flip_now.group = g;
    flip_now.preset = preset;
    if (preset) begin
      flip_now.value = BKG_POISON - BKG_W'($urandom_range(60, 1));
      m_sum[b][g]    = flip_now.value;
      m_parity[b][g] = ^flip_now.value;
      n_presets++;
    end else begin
      flip_now.bit_index = $urandom_range(BKG_W, 0);
      if (flip_now.bit_index == BKG_W) m_parity[b][g] = !m_parity[b][g];
      else m_sum[b][g][flip_now.bit_index] = !m_sum[b][g][flip_now.bit_index];
      n_sum_flips[b]++;
    end
  endtask

  task automatic apply_flip();
    if (flip_now.preset) begin
      dut.sum[flip_now.bank][flip_now.group] = flip_now.value;
      dut.sum_parity[flip_now.bank][flip_now.group] = ^flip_now.value;
    end else if (flip_now.bit_index == BKG_W) begin
      dut.sum_parity[flip_now.bank][flip_now.group] =
          !dut.sum_parity[flip_now.bank][flip_now.group];
    end else begin
      dut.sum[flip_now.bank][flip_now.group][flip_now.bit_index] =
          !dut.sum[flip_now.bank][flip_now.group][flip_now.bit_index];
    end
    flip_now.valid = 1'b0;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && flip_now.valid && (ctx_bus.phase == PHASE_W'(FLIP_PHASE))) apply_flip();
    end
  end

  // BANK COMPARISON
  // The written sums of both banks are compared with the model in every crossing.
  always @(negedge clk) begin
    if (rst_n && (ctx_bus.phase == PHASE_W'(COMPARE_PHASE)) && !ctx_bus.xing) begin
      n_compares++;
      for (int b = 0; b < 2; b++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (m_known[b][g] && ((dut.sum[b][g] !== m_sum[b][g]) ||
                                (dut.sum_parity[b][g] !== m_parity[b][g])))
            fail($sformatf(
                 "bank %0d group %0d holds %h parity %b, expected %h parity %b",
                 b,
                 g,
                 dut.sum[b][g],
                 dut.sum_parity[b][g],
                 m_sum[b][g],
                 m_parity[b][g]
                 ));
        end
      end
    end
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && rdo.valid) begin
      if (ctx_bus.phase != PHASE_W'(SEND_PHASE)) fail($sformatf("sum sent in phase %0d", ctx_bus.phase));
      if (exp_sums.size() == 0) begin
        fail($sformatf("unexpected sum of group %0d tag %0d", rdo.group, rdo.tag));
      end else begin
        sent_t e;
        e = exp_sums.pop_front();
        if ((rdo.tag !== e.tag) || (rdo.group !== e.group) || (rdo.sum !== e.sum) ||
            (rdo.parity !== e.parity))
          fail($sformatf(
               "sum of group %0d tag %0d: %h parity %b, expected group %0d tag %0d: %h parity %b",
               rdo.group,
               rdo.tag,
               rdo.sum,
               rdo.parity,
               e.group,
               e.tag,
               e.sum,
               e.parity
               ));
      end
    end
    if (rst_n && err.valid) begin
      if (exp_events.size() == 0) begin
        fail($sformatf("unexpected event %s tag %0d a %h", err.ev.code.name(), err.ev.tag, err.ev.a));
      end else begin
        ulm_event_t e;
        e = exp_events.pop_front();
        if (err.ev !== e)
          fail($sformatf(
               "event %s tag %0d a %h b %h, expected %s tag %0d a %h",
               err.ev.code.name(),
               err.ev.tag,
               err.ev.a,
               err.ev.b,
               e.code.name(),
               e.tag,
               e.a
               ));
      end
    end
  end

  // DRIVER
  // The counts of a crossing arrive in the same crossing (as from the group reducer) or in the
  // next one, in any phase up to the transfer phase.
  typedef struct {
    bit                                  valid;
    ulm_ctx_t                            ctx;
    logic [NUM_GROUPS-1:0][HITCNT_W-1:0] oot;
    logic [NUM_GROUPS-1:0]               check;
  } arrival_t;

  bit       next_crossing;  // counts arrive one crossing late
  arrival_t held;

  task automatic drive_crossing(input ulm_ctx_t x, input bit soft_reset_pulse,
                                input arrival_t arriving);
    int len;
    int r;
    int in_phase;
    r = $urandom_range(31, 0);
    if (r == 0) len = 11;
    else if (r == 1) len = $urandom_range(23, 13);
    else len = 12;
    in_phase = ($urandom_range(3, 0) == 0) ? $urandom_range(10, 1) : 7;

    for (int c = 0; c < len; c++) begin
      ctx_bus.phase      <= (c < FREE_PHASE) ? PHASE_W'(c) : PHASE_W'(FREE_PHASE);
      ctx_bus.xing       <= (c == 0);
      ctx_bus.soft_reset <= (c == 0) && soft_reset_pulse;
      if (c == 0) ctx_bus.ctx <= x;
      if ((c == in_phase) && arriving.valid) begin
        bkg.valid <= 1'b1;
        bkg.ctx   <= arriving.ctx;
        bkg.oot   <= arriving.oot;
        bkg.check <= arriving.check;
      end else begin
        bkg.valid <= 1'b0;
        bkg.oot   <= {NUM_GROUPS * HITCNT_W{1'bx}};
      end
      @(posedge clk);
    end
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
  bit                flips_on;

  task automatic open_nibble(input bit is_discard);
    tag++;
    restart = 1'b1;
    discard = is_discard;
    orbit_in_nibble = 0;
  endtask

  // One crossing time: the sequencer's next context, the model, then the drive.
  task automatic step(input bit advance, input bit soft_reset_now, input bit nibble_start_now);
    ulm_ctx_t x;
    arrival_t now;
    arrival_t arriving;
    bit       sr;
    bit       check_flipped;
    sr = 1'b0;

    if (advance) begin
      bunch = (bunch + 1) % orbit_len;
      if (bunch == 0) begin
        orbit++;
        orbit_in_nibble++;
        if (soft_reset_now) begin
          sr = 1'b1;
          n_soft_resets++;
          open_nibble(1'b1);
        end else if (nibble_start_now) begin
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
    x.bunch = BUNCH_W'(bunch);
    x.orbit = orbit;
    x.tag = tag;
    x.restart = restart && run;
    x.discard = discard && run;
    x.run = run;

    now.valid = 1'b1;
    now.ctx   = x;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int r;
      r = $urandom_range(9, 0);
      now.oot[g] = (r < 3) ? '0 : (r == 9) ? HITCNT_W'(PORT_CHANNELS) :
          HITCNT_W'($urandom_range(PORT_CHANNELS, 0));
      now.check[g] = ^now.oot[g];
    end
    check_flipped = 1'b0;
    if (flips_on && run && ($urandom_range(149, 0) == 0)) begin
      int g;
      g = $urandom_range(NUM_GROUPS - 1, 0);
      now.check[g] = !now.check[g];
      check_flipped = 1'b1;
      n_check_flips++;
    end
    arriving = next_crossing ? held : now;
    held = now;

    // model of this crossing time
    if (sr) begin
      m_pending.valid = 1'b0;
      h_active = 1'b0;
      m_drop = 1'b1;
    end else if (m_pending.valid) begin
      model_add(m_pending);
      m_pending.valid = 1'b0;
    end
    if (!sec_bkg) h_active = 1'b0;
    if (h_active) model_handover_step();
    if (arriving.valid) model_arrival(arriving.ctx, arriving.oot, arriving.check);

    // A count check bit and a stored sum of the same addition fail together now and then.
    if (check_flipped && !next_crossing && ($urandom_range(1, 0) == 0)) plan_flip(1'b0, int'(tag[0]));
    if (flips_on && ($urandom_range(59, 0) == 0)) plan_flip(1'b0, -1);
    if (flips_on && run && ($urandom_range(399, 0) == 0)) plan_flip(1'b1, int'(tag[0]));
    drive_crossing(x, sr, arriving);
  endtask

  // Run from run start for a number of nibble boundaries, then stop at the orbit start after the
  // last restart orbit and leave the run off for a few orbits.
  task automatic run_config(input int length, input int boundaries, input bit with_commands,
                            input bit section_on, input bit late_counts);
    int boundaries_seen;
    bit soft_reset_done[8];
    bit nibble_start_done[8];
    soft_reset_done = '{default: 1'b0};
    nibble_start_done = '{default: 1'b0};
    orbit_len = length;
    sec_bkg = section_on;
    next_crossing = late_counts;
    cfg_bus.cfg.orbit_len = LEN_W'(length);
    cfg_bus.cfg.sec_bkg = section_on;
    $display("config: L = %0d, %0d nibble boundaries, section %0s, counts %0s", length, boundaries,
             section_on ? "on" : "off", late_counts ? "one crossing late" : "in their crossing");

    // run start at an orbit start
    while (bunch != orbit_len - 1) step(1'b1, 1'b0, 1'b0);
    run = 1'b1;
    step(1'b1, 1'b0, 1'b1);
    boundaries_seen = 0;
    while (1) begin
      bit sr;
      bit ns;
      sr = 1'b0;
      ns = 1'b0;
      // commands act at an orbit start that does not begin or lie in a restart orbit
      if (with_commands && (bunch == orbit_len - 1) && !restart &&
          (orbit_in_nibble < NIBBLE_ORBITS - 1)) begin
        if ((boundaries_seen == 1) && !soft_reset_done[1]) begin
          sr = 1'b1;
          soft_reset_done[1] = 1'b1;
        end else if ((boundaries_seen == 3) && !nibble_start_done[3]) begin
          ns = 1'b1;
          nibble_start_done[3] = 1'b1;
          n_nibble_starts++;
        end else if ((boundaries_seen == 4) && !soft_reset_done[4]) begin
          sr = 1'b1;
          soft_reset_done[4] = 1'b1;
        end
      end
      step(1'b1, sr, ns);
      if ((bunch == 0) && restart && !discard) boundaries_seen++;
      if ((boundaries_seen == boundaries) && (orbit_in_nibble == 0) && (bunch == orbit_len - 1))
        break;
    end

    // run stop at the next orbit start
    run = 1'b0;
    for (int i = 0; i < 2 * orbit_len; i++) step(1'b1, 1'b0, 1'b0);
    if (exp_sums.size() != 0) fail($sformatf("%0d sums missing", exp_sums.size()));
    if (exp_events.size() != 0) fail($sformatf("%0d events missing", exp_events.size()));
    if (!stat.bkg_idle) fail("background counters not idle after the run");
  endtask

  // MAIN
  logic [NTAG_W-1:0] last_tag_on;

  initial begin
    errors = 0;
    rst_n = 1'b0;
    cfg_bus.cfg = '0;
    cfg_bus.ctrl = '0;
    ctx_bus.phase = PHASE_W'(FREE_PHASE);
    ctx_bus.xing = 1'b0;
    ctx_bus.ctx = '0;
    ctx_bus.soft_reset = 1'b0;
    bkg.valid = 1'b0;
    bkg.ctx = '0;
    bkg.oot = '0;
    bkg.check = '0;
    m_seen = 1'b0;
    m_last_tag = '0;
    m_drop = 1'b0;
    m_pending.valid = 1'b0;
    h_active = 1'b0;
    flip_now.valid = 1'b0;
    held.valid = 1'b0;
    for (int b = 0; b < 2; b++) for (int g = 0; g < NUM_GROUPS; g++) m_known[b][g] = 1'b0;
    bunch = 0;
    orbit = 0;
    tag = '0;
    run = 1'b0;
    restart = 1'b0;
    discard = 1'b0;
    orbit_len = MIN_ORBIT;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    flips_on = 1'b1;
    run_config(MIN_ORBIT, 7, 1'b1, 1'b1, 1'b0);
    last_tag_on = tag;

    // A run without the section over three nibbles brings the tag round to that of the last
    // nibble of the run before, so the next run's first crossing only differs from the run
    // without the section.
    flips_on = 1'b0;
    run_config(MIN_ORBIT, 2, 1'b0, 1'b0, 1'b0);
    if ((tag + NTAG_W'(1)) != last_tag_on) fail("the run without the section did not bring the tag round");

    flips_on = 1'b1;
    run_config(93, 6, 1'b1, 1'b1, 1'b1);
    run_config(MIN_ORBIT, 5, 1'b1, 1'b1, 1'b0);

    $display("%0d sums sent (%0d poison), %0d cleared, %0d first crossings (%0d discard)", n_sent,
             n_sent_poison, n_cleared, n_first, n_first_discard);
    $display("%0d soft resets, %0d nibble starts, %0d crossings dropped", n_soft_resets,
             n_nibble_starts, n_dropped);
    $display("flips: %0d in bank 0, %0d in bank 1, %0d count check bits, %0d presets", n_sum_flips[0],
             n_sum_flips[1], n_check_flips, n_presets);
    $display("failures: addition %0d %0d (bank 0 1), counts %0d, %0d with two groups, hand-over %0d %0d",
             n_add_fail_sum[0], n_add_fail_sum[1], n_add_fail_count, n_add_multi,
             n_handover_fail[0], n_handover_fail[1]);
    $display("%0d saturated additions, %0d bank comparisons", n_saturated, n_compares);

    // stimulus coverage
    if ((n_sent == 0) || (n_cleared == 0) || (n_first_discard == 0) || (n_first == n_first_discard))
      fail("hand-overs not covered");
    if ((n_soft_resets == 0) || (n_nibble_starts == 0) || (n_dropped == 0))
      fail("soft reset, nibble start or drop not covered");
    if ((n_add_fail_sum[0] == 0) || (n_add_fail_sum[1] == 0) || (n_add_fail_count == 0))
      fail("addition failures not covered in both banks and the counts");
    if ((n_handover_fail[0] == 0) || (n_handover_fail[1] == 0))
      fail("hand-over failures not covered in both banks");
    if ((n_saturated == 0) || (n_sent_poison == 0)) fail("saturation not covered");
    if (n_add_multi == 0) fail("no addition with two failing groups");

    if (errors == 0) $display("RESULT: PASS tb_bkg_count");
    else $display("RESULT: FAIL tb_bkg_count (%0d errors)", errors);
    $finish;
  end

endmodule
