// Directed testbench of the orbit sequencer's scan steps, BCR check and strobe relock.
module tb_orbit_seq;
  import ulm_pkg::*;

  localparam int ORBIT_LEN = 16;
  localparam int LAST_BUNCH = ORBIT_LEN - 1;
  localparam int PULSE_PHASE = 3;
  localparam int BCR_PHASE = 5;
  localparam longint WATCHDOG = 4_000_000;

  // DUT
  logic                clk;
  logic                rst_n;
  logic                bx_strobe;
  logic [NUM_MAPS-1:0] tag_held;
  logic                run_enable;
  logic                scan_mode;
  logic [ NSIZE_W-1:0] nibble_size;
  int                  orbit_len_cfg;
  int                  bc_offset_cfg;

  ulm_fast_if fast ();
  ulm_cfg_if cfg ();
  ulm_ctx_if ctx ();
  ulm_err_if err ();
  ulm_stat_if stat ();

  ulm_orbit_seq dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .bx_strobe(bx_strobe),
      .tag_held (tag_held),
      .fast     (fast),
      .cfg      (cfg),
      .ctx      (ctx),
      .err      (err),
      .stat     (stat)
  );

  always_comb begin
    cfg.cfg             = '0;
    cfg.cfg.orbit_len   = LEN_W'(orbit_len_cfg);
    cfg.cfg.bc_offset   = BUNCH_W'(bc_offset_cfg);
    cfg.cfg.nibble_size = nibble_size;
    cfg.cfg.scan_mode   = scan_mode;
    cfg.ctrl            = '0;
    cfg.ctrl.run_enable = run_enable;
  end

  // CLOCK AND STROBE
  longint cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // BEAM
  // The strobe and the command line follow crossings of the beam, which keep the twelve-cycle grid
  // of the cycle counter until a crossing is stretched. The beam's bunch count follows every BCR
  // except the stray ones.
  bit     stray_strobe;
  int     beam_phase;
  int     beam_length;
  longint beam_crossing;
  int     beam_bunch;
  int     stretch_at      [longint];  // cycles added to a beam crossing
  bit     strobe_drop_at  [longint];
  bit     bcr_drop_at     [longint];  // on-time BCRs left out
  bit     bcr_extra_at    [longint];  // other BCRs, 1 when the beam's count follows it
  bit     bcr_follow;                 // on-time BCRs by the block's own count

  initial begin
    beam_phase    = 0;
    beam_length   = NUM_PHASES;
    beam_crossing = 0;
    beam_bunch    = 0;
  end

  function automatic bit bcr_on_time(input longint crossing, input int bunch);
    int expected;
    expected = (bc_offset_cfg % orbit_len_cfg + orbit_len_cfg - 1) % orbit_len_cfg;
    return bunch == expected && !bcr_drop_at.exists(crossing);
  endfunction

  function automatic bit bcr_sent(input longint crossing, input int bunch);
    return bcr_on_time(crossing, bunch) || bcr_extra_at.exists(crossing);
  endfunction

  function automatic bit bcr_moves(input longint crossing, input int bunch);
    return bcr_on_time(crossing, bunch) || (bcr_extra_at.exists(crossing) && bcr_extra_at[crossing]);
  endfunction

  always @(posedge clk) begin
    if (beam_phase + 1 < beam_length) begin
      beam_phase <= beam_phase + 1;
    end else begin
      beam_phase    <= 0;
      beam_crossing <= beam_crossing + 1;
      beam_length   <= NUM_PHASES +
          (stretch_at.exists(beam_crossing + 1) ? stretch_at[beam_crossing+1] : 0);
      beam_bunch    <= bcr_moves(beam_crossing, beam_bunch) ? bc_offset_cfg % orbit_len_cfg :
          (beam_bunch + 1) % orbit_len_cfg;
    end
  end

  always @(negedge clk) begin
    bx_strobe <= (beam_phase == 0 && !strobe_drop_at.exists(beam_crossing)) || stray_strobe;
  end

  // On-time BCRs keep the flywheel quiet during the scan part, so every event the sequencer raises
  // there is a scan or opening event.
  always @(negedge clk) begin
    if (bcr_follow)
      fast.bcr <= rst_n && ctx.phase == PHASE_W'(BCR_PHASE) && int'(ctx.ctx.bunch) == LAST_BUNCH;
    else fast.bcr <= beam_phase == BCR_PHASE && bcr_sent(beam_crossing, beam_bunch);
  end

  // MODEL
  int                        errors;
  bit                        synced;
  int                        model_bunch;
  logic       [ ORBIT_W-1:0] model_orbit;
  logic       [NIBBLE_W-1:0] model_nibble;
  int                        model_orbit_in_nibble;
  bit                        model_restart;
  bit                        model_discard;
  bit                        model_run;
  bit                        model_soft_reset;
  bit                        model_scan;
  bit                        model_uncertain;
  bit                        model_nib_uncertain;
  logic       [  SCAN_STEP_W-1:0] model_step;
  bit                        model_flush_event;
  bit                        model_step_outside;
  bit                        model_mark;
  bit                        pend_ecr;
  bit                        pend_nstart;
  bit                        pend_sreset;
  bit                        pend_step;
  logic       [  SCAN_STEP_W-1:0] pend_step_number;

  ulm_event_t                expect_events          [$];
  ulm_event_t                seen_events            [$];

  // Coverage of the cases the directed part is meant to reach
  int                        cov_step_act;
  int                        cov_step_boundary;
  int                        cov_step_held_boundary;
  int                        cov_step_wait;
  int                        cov_step_sreset;
  int                        cov_step_stop;
  int                        cov_step_idle;
  int                        cov_step_run_start;
  int                        cov_step_outside;
  int                        cov_flush_event;
  int                        cov_open_uncertain;
  int                        cov_step_after_mark;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic ulm_scan_word_t model_status();
    ulm_scan_word_t word;
    word           = '0;
    word.scan      = model_scan;
    word.uncertain = model_run ? model_nib_uncertain : model_uncertain;
    word.step      = model_step;
    return word;
  endfunction

  function automatic void model_cross_end();
    int bunch_next;
    bit orbit_start;
    bit boundary;
    bit held;
    bit tag_wait;
    bit commands;
    bit act;
    bit run_start;
    bit opens;
    ulm_scan_word_t word;

    bunch_next = (model_bunch + 1 >= ORBIT_LEN) ? 0 : model_bunch + 1;
    orbit_start = (bunch_next == 0);
    boundary = orbit_start && model_run && !model_mark &&
        (model_orbit_in_nibble >= (1 << nibble_size) - 1);
    held = tag_held[NTAG_W'(model_nibble+1)];
    tag_wait = held && run_enable && !pend_sreset && (!model_run || pend_nstart || pend_step);
    commands = pend_ecr || pend_nstart || pend_sreset || pend_step || (run_enable != model_run);
    if (!orbit_start || model_mark) act = 1'b0;
    else if (boundary) act = pend_step;
    else act = !tag_wait && commands;
    run_start = act && run_enable && !model_run;
    opens = (boundary && !(act && !run_enable)) || (act && !boundary && (run_start ||
        (model_run && run_enable && (pend_nstart || pend_sreset || pend_step))));

    if (model_flush_event) begin
      expect_events.push_back('{EV_STEP_UNCERTAIN, NTAG_W'(model_nibble), '0, '0});
      cov_flush_event++;
    end
    model_flush_event = 1'b0;
    if (model_mark) begin
      expect_events.push_back('{EV_STROBE, NTAG_W'(model_nibble), '0,
                              {20'(model_orbit_in_nibble), 12'(model_bunch)}});
      if (orbit_start && pend_step) cov_step_after_mark++;
    end
    model_mark = 1'b0;

    if (orbit_start && tag_wait && !boundary && pend_step) cov_step_wait++;
    if (act && pend_step) begin
      cov_step_act++;
      if (boundary) cov_step_boundary++;
      if (boundary && held) cov_step_held_boundary++;
      if (pend_sreset) cov_step_sreset++;
      if (model_run && !run_enable) cov_step_stop++;
      if (!model_run && !run_enable) cov_step_idle++;
      if (run_start) cov_step_run_start++;
    end

    model_soft_reset = act && pend_sreset;
    model_step_outside = act && pend_step && !opens;
    if (model_step_outside) cov_step_outside++;
    model_bunch = bunch_next;
    if (orbit_start) model_orbit = (act && pend_ecr) ? '0 : model_orbit + 1'b1;
    if (act) begin
      if (pend_step) model_step = pend_step_number;
      else if (run_start || pend_sreset) model_step = '0;
      model_run    = run_enable;
      pend_ecr    = 1'b0;
      pend_nstart = 1'b0;
      pend_sreset = 1'b0;
      pend_step   = 1'b0;
    end

    if (opens) begin
      model_nibble          = model_nibble + 1'b1;
      model_orbit_in_nibble = 0;
      model_restart         = 1'b1;
      model_discard         = act;
      model_nib_uncertain   = model_uncertain;
      if (model_uncertain) cov_open_uncertain++;
      expect_events.push_back('{EV_NIB_OPEN, NTAG_W'(model_nibble), 32'(model_nibble),
                              32'(model_orbit)});
      if (model_scan) begin
        word           = '0;
        word.scan      = 1'b1;
        word.uncertain = model_uncertain;
        word.step      = model_step;
        expect_events.push_back('{EV_SCAN_OPEN, NTAG_W'(model_nibble), 32'(word), '0});
      end
    end else if (orbit_start) begin
      model_orbit_in_nibble++;
      model_restart = 1'b0;
      model_discard = 1'b0;
    end
  endfunction

  // Events of one crossing end may come in any order, except that the scan opening follows the
  // nibble opening.
  function automatic void compare_events();
    int open_at;
    int scan_at;
    bit found;
    open_at = -1;
    scan_at = -1;
    foreach (seen_events[i]) begin
      if (seen_events[i].code == EV_NIB_OPEN) open_at = i;
      if (seen_events[i].code == EV_SCAN_OPEN) scan_at = i;
    end
    if (scan_at >= 0 && scan_at < open_at) fail("EV_SCAN_OPEN before EV_NIB_OPEN");
    foreach (seen_events[i]) begin
      found = 1'b0;
      for (int j = 0; j < expect_events.size(); j++) begin
        if (expect_events[j] === seen_events[i]) begin
          expect_events.delete(j);
          found = 1'b1;
          break;
        end
      end
      if (!found)
        fail($sformatf(
             "unexpected event %s tag %0d a %h b %h",
             seen_events[i].code.name(),
             seen_events[i].tag,
             seen_events[i].a,
             seen_events[i].b
             ));
    end
    foreach (expect_events[j])
    fail($sformatf(
         "missing event %s tag %0d a %h b %h",
         expect_events[j].code.name(),
         expect_events[j].tag,
         expect_events[j].a,
         expect_events[j].b
         ));
    expect_events.delete();
    seen_events.delete();
  endfunction

  function automatic void compare_crossing();
    if (int'(ctx.ctx.bunch) != model_bunch)
      fail($sformatf("bunch %0d, expected %0d", ctx.ctx.bunch, model_bunch));
    if (ctx.ctx.orbit != model_orbit)
      fail($sformatf("orbit %0d, expected %0d", ctx.ctx.orbit, model_orbit));
    if (ctx.ctx.run != model_run) fail($sformatf("run %0b, expected %0b", ctx.ctx.run, model_run));
    if (ctx.soft_reset != model_soft_reset)
      fail($sformatf("soft reset %0b, expected %0b", ctx.soft_reset, model_soft_reset));
    if (stat.seq_scan != model_status())
      fail($sformatf("scan status %h, expected %h", stat.seq_scan, model_status()));
    if (stat.seq_step_outside != model_step_outside)
      fail($sformatf("step outside a run %0b, expected %0b", stat.seq_step_outside,
                     model_step_outside));
    if (model_run) begin
      if (ctx.ctx.tag != NTAG_W'(model_nibble))
        fail($sformatf("tag %0d, expected %0d", ctx.ctx.tag, NTAG_W'(model_nibble)));
      if (ctx.ctx.restart != model_restart)
        fail($sformatf("restart %0b, expected %0b", ctx.ctx.restart, model_restart));
      if (ctx.ctx.discard != model_discard)
        fail($sformatf("discard %0b, expected %0b", ctx.ctx.discard, model_discard));
    end
  endfunction

  // The event of a crossing end appears from the second cycle of the next crossing, so the events
  // seen up to and including a crossing's first cycle belong to the crossing end before the last.
  always @(negedge clk) begin
    if (rst_n && synced) begin
      if (err.valid) seen_events.push_back(err.ev);
      if (ctx.xing) begin
        compare_events();
        model_cross_end();
        compare_crossing();
      end else if (stat.seq_step_outside) begin
        fail("step outside a run flagged after the first cycle of a crossing");
      end
    end
  end

  // BEAM CHECK
  // Every beam crossing outside the skipped ones starts with a crossing of the block at the beam's
  // bunch, and no crossing of the block starts elsewhere. Only the first few mismatches of a case
  // are printed.
  bit         beam_check;
  longint     skip_from;
  longint     skip_to;
  int         beam_errors;
  int         ev_count     [32];
  ulm_event_t bcr_events   [$];

  function automatic void beam_fail(string message);
    if (beam_errors < 5) fail(message);
    else errors++;
    beam_errors++;
  endfunction

  always @(negedge clk) begin
    if (rst_n && beam_check && !(beam_crossing >= skip_from && beam_crossing <= skip_to)) begin
      if (beam_phase == 0 && !ctx.xing)
        beam_fail($sformatf("beam crossing %0d starts inside a crossing of the block", beam_crossing));
      else if (beam_phase == 0 && int'(ctx.ctx.bunch) != beam_bunch)
        beam_fail($sformatf("bunch %0d at beam crossing %0d, expected %0d", ctx.ctx.bunch,
                            beam_crossing, beam_bunch));
      if (ctx.xing && beam_phase != 0)
        beam_fail($sformatf("crossing of the block starts in phase %0d of beam crossing %0d",
                            beam_phase, beam_crossing));
    end
  end

  always @(negedge clk) begin
    if (rst_n && !synced && err.valid) begin
      ev_count[err.ev.code]++;
      if (err.ev.code inside {EV_BCR_EARLY, EV_BCR_LATE, EV_BCR_MISSING, EV_BCR_JUMP})
        bcr_events.push_back(err.ev);
    end
  end

  function automatic void clear_events();
    foreach (ev_count[i]) ev_count[i] = 0;
    bcr_events.delete();
  endfunction

  function automatic void expect_count(input ulm_ev_e code, input int count);
    if (ev_count[code] != count)
      fail($sformatf("%s raised %0d times, expected %0d", code.name(), ev_count[code], count));
  endfunction

  function automatic void expect_tags(input ulm_ev_e code, input logic [NTAG_W-1:0] tag);
    foreach (bcr_events[i]) begin
      if (bcr_events[i].code == code && bcr_events[i].tag != tag)
        fail($sformatf("%s with tag %0d, expected %0d", code.name(), bcr_events[i].tag, tag));
    end
  endfunction

  // STIMULUS
  task automatic wait_xing();
    do @(negedge clk); while (!ctx.xing);
  endtask

  // Waits for a run crossing of the model and returns at its pulse phase.
  task automatic go_to(input int orbit_in_nibble, input int bunch);
    do begin
      wait_xing();
      @(negedge clk);
    end while (!(model_run && model_orbit_in_nibble == orbit_in_nibble && model_bunch == bunch));
    repeat (PULSE_PHASE - 1) @(negedge clk);
  endtask

  task automatic go_to_bunch(input int bunch);
    do begin
      wait_xing();
      @(negedge clk);
    end while (model_bunch != bunch);
    repeat (PULSE_PHASE - 1) @(negedge clk);
  endtask

  task automatic pulse_step(input logic [SCAN_STEP_W-1:0] number);
    fast.scan_step <= 1'b1;
    fast.step      <= number;
    if (model_scan) begin
      pend_step        = 1'b1;
      pend_step_number = number;
      model_uncertain  = 1'b0;
    end
    @(negedge clk);
    fast.scan_step <= 1'b0;
    fast.step      <= '0;
  endtask

  task automatic pulse_flush();
    fast.flush <= 1'b1;
    if (model_scan) begin
      model_uncertain = 1'b1;
      if (model_run) begin
        model_nib_uncertain = 1'b1;
        model_flush_event   = 1'b1;
      end
    end
    @(negedge clk);
    fast.flush <= 1'b0;
  endtask

  task automatic pulse_ecr();
    fast.ecr <= 1'b1;
    pend_ecr = 1'b1;
    @(negedge clk);
    fast.ecr <= 1'b0;
  endtask

  task automatic pulse_soft_reset();
    fast.soft_reset <= 1'b1;
    pend_sreset = 1'b1;
    @(negedge clk);
    fast.soft_reset <= 1'b0;
  endtask

  task automatic pulse_nibble_start();
    fast.nibble_start <= 1'b1;
    pend_nstart = 1'b1;
    @(negedge clk);
    fast.nibble_start <= 1'b0;
  endtask

  task automatic set_scan_mode(input bit on);
    scan_mode  = on;
    model_scan = on;
    if (!on) begin
      model_uncertain = 1'b0;
      pend_step       = 1'b0;
    end
  endtask

  task automatic wait_orbits(input int count);
    repeat (count * ORBIT_LEN) wait_xing();
  endtask

  task automatic expect_dut(input bit condition, input string message);
    if (!condition) fail(message);
  endtask

  // SCENARIOS
  task automatic step_outside_run();
    go_to_bunch(4);
    pulse_step(16'h0101);
    go_to_bunch(2);
    expect_dut(stat.seq_scan.step == 16'h0101 && !ctx.ctx.run,
               "a step outside a run sets only the number");
    pulse_flush();
    go_to_bunch(2);
    expect_dut(stat.seq_scan.uncertain, "a flush outside a run sets the sticky flag");
  endtask

  // A soft reset outside a run yields the number to a step acting with it.
  task automatic step_with_soft_reset_outside_run();
    go_to_bunch(5);
    pulse_soft_reset();
    pulse_step(16'h0E0E);
    go_to_bunch(2);
    expect_dut(stat.seq_scan.step == 16'h0E0E && !ctx.ctx.run,
               "a step acting with a soft reset outside a run sets its number");
  endtask

  // A run start clears the number and the step accepted last clears the flag.
  task automatic run_start_with_and_without_step();
    go_to_bunch(6);
    run_enable = 1'b1;
    go_to(0, 2);
    expect_dut(ctx.ctx.run && stat.seq_scan.step == '0 && stat.seq_scan.uncertain,
               "a run start without a step clears the number and keeps the flag");
    go_to(3, 5);
    run_enable = 1'b0;
    wait_orbits(1);
    go_to_bunch(8);
    expect_dut(!ctx.ctx.run, "a run stop acts at the next orbit start");
    pulse_step(16'h0202);
    run_enable = 1'b1;
    go_to(0, 1);
    expect_dut(ctx.ctx.run && stat.seq_scan.step == 16'h0202 && !stat.seq_scan.uncertain,
               "a step acting with a run start gives its number");
  endtask

  task automatic step_in_ordinary_orbit();
    go_to(5, 7);
    pulse_step(16'h0303);
    go_to(0, 0);
    expect_dut(ctx.ctx.restart && ctx.ctx.discard && stat.seq_scan.step == 16'h0303,
               "a step in an ordinary orbit opens a discard restart at the next orbit start");
  endtask

  task automatic step_in_restart_orbit();
    int nibble_before;
    go_to(0, 9);
    nibble_before = int'(model_nibble);
    pulse_step(16'h0404);
    wait_orbits(1);
    expect_dut(int'(model_nibble) == nibble_before + 1 && stat.seq_scan.step == 16'h0404,
               "a step in a restart orbit acts when that orbit ends");
  endtask

  // An ECR sent with the step acts at the boundary as well.
  task automatic step_in_last_orbit(input logic [SCAN_STEP_W-1:0] number, input int bunch,
                                    input bit with_ecr);
    go_to((1 << nibble_size) - 1, bunch);
    if (with_ecr) pulse_ecr();
    pulse_step(number);
    go_to(0, 2);
    expect_dut(ctx.ctx.restart && ctx.ctx.discard && stat.seq_scan.step == number,
               "a step at a boundary abandons the ended nibble");
    if (with_ecr) expect_dut(ctx.ctx.orbit == '0, "an ECR acts with a step at a boundary");
  endtask

  task automatic step_at_held_boundary();
    go_to((1 << nibble_size) - 1, 3);
    tag_held[NTAG_W'(model_nibble+1)] = 1'b1;
    pulse_step(16'h0606);
    go_to(0, 2);
    tag_held = '0;
    expect_dut(ctx.ctx.discard && stat.seq_scan.step == 16'h0606,
               "a boundary never waits for a held tag");
  endtask

  // The second step arrives in the restart orbit of the first and acts at the next orbit start.
  // The third finds its tag held and waits until it is released.
  task automatic back_to_back_steps();
    int nibble_before;
    go_to(4, 12);
    pulse_step(16'h0707);
    go_to(0, 4);
    pulse_step(16'h0708);
    go_to(0, 4);
    expect_dut(ctx.ctx.discard && stat.seq_scan.step == 16'h0708,
               "steps act at consecutive orbit starts");
    tag_held[NTAG_W'(model_nibble+1)] = 1'b1;
    nibble_before = int'(model_nibble);
    pulse_step(16'h0709);
    wait_orbits(3);
    expect_dut(int'(model_nibble) == nibble_before && stat.seq_scan.step == 16'h0708,
               "a step waits while its tag is held");
    go_to_bunch(9);
    tag_held = '0;
    go_to(0, 1);
    expect_dut(ctx.ctx.discard && stat.seq_scan.step == 16'h0709, "a waiting step acts at release");
  endtask

  task automatic replaced_step();
    go_to(2, 3);
    pulse_step(16'h0801);
    go_to(2, 9);
    pulse_step(16'h0802);
    pulse_nibble_start();
    go_to(0, 1);
    expect_dut(stat.seq_scan.step == 16'h0802, "a later step replaces the number");
  endtask

  task automatic step_with_soft_reset();
    go_to(3, 5);
    pulse_soft_reset();
    go_to(3, 8);
    pulse_step(16'h0909);
    go_to(0, 1);
    expect_dut(stat.seq_scan.step == 16'h0909, "a step acting with a soft reset gives its number");
    go_to(2, 5);
    pulse_soft_reset();
    go_to(0, 1);
    expect_dut(stat.seq_scan.step == '0, "a soft reset alone clears the number");
  endtask

  task automatic flushes_around_step();
    go_to(1, 6);
    pulse_flush();
    go_to(1, 8);
    expect_dut(stat.seq_scan.uncertain, "a flush marks the running nibble");
    go_to((1 << nibble_size) - 1, LAST_BUNCH);
    pulse_flush();
    go_to(0, 1);
    expect_dut(stat.seq_scan.uncertain, "a nibble opened after a flush is uncertain");
    go_to(2, 4);
    pulse_step(16'h0A0A);
    go_to(0, 1);
    expect_dut(!stat.seq_scan.uncertain, "an accepted step clears the flag");
    go_to(3, 4);
    pulse_step(16'h0A0B);
    go_to(3, 10);
    pulse_flush();
    go_to(0, 1);
    expect_dut(stat.seq_scan.uncertain && stat.seq_scan.step == 16'h0A0B,
               "a flush after an accepted step marks the step's nibble");
  endtask

  task automatic step_with_run_stop();
    go_to(2, 6);
    run_enable = 1'b0;
    pulse_step(16'h0B0B);
    go_to_bunch(2);
    expect_dut(!ctx.ctx.run && stat.seq_scan.step == 16'h0B0B,
               "a run stop with a step opens no nibble");
  endtask

  // A stray strobe in the last crossing of an orbit marks it, so a step pending there waits one
  // more orbit. At a boundary the marked nibble runs one orbit long and then ends with the step.
  task automatic strobe_mark();
    stray_strobe = 1'b1;
    model_mark   = model_run;
    @(negedge clk);
    stray_strobe = 1'b0;
  endtask

  task automatic step_after_marked_crossing();
    int nibble_before;
    go_to(5, 10);
    nibble_before = int'(model_nibble);
    pulse_step(16'h0D01);
    go_to(5, LAST_BUNCH);
    strobe_mark();
    go_to(6, 2);
    expect_dut(int'(model_nibble) == nibble_before && ctx.ctx.nib_bad,
               "no step acts after a marked crossing");
    wait_orbits(1);
    expect_dut(int'(model_nibble) == nibble_before + 1 && stat.seq_scan.step == 16'h0D01,
               "the step acts at the next orbit start");
    nibble_before = int'(model_nibble);
    go_to((1 << nibble_size) - 1, 6);
    pulse_step(16'h0D02);
    go_to((1 << nibble_size) - 1, LAST_BUNCH);
    strobe_mark();
    go_to(1 << nibble_size, 2);
    expect_dut(int'(model_nibble) == nibble_before, "a marked nibble runs one orbit long");
    wait_orbits(1);
    expect_dut(ctx.ctx.discard && stat.seq_scan.step == 16'h0D02,
               "the step acts where the marked nibble ends");
  endtask

  task automatic scan_mode_off();
    logic [SCAN_STEP_W-1:0] step_before;
    set_scan_mode(1'b0);
    go_to_bunch(3);
    expect_dut(stat.seq_scan == ulm_scan_word_t'({16'd0, stat.seq_scan.step}),
               "scan mode off clears the flag");
    run_enable = 1'b1;
    go_to(1, 5);
    step_before = stat.seq_scan.step;
    pulse_step(16'h0C0C);
    pulse_flush();
    wait_orbits(2);
    expect_dut(stat.seq_scan.step == step_before && model_orbit_in_nibble == 3,
               "a step is ignored with scan mode off");
    go_to(4, 2);
    run_enable = 1'b0;
    wait_orbits(1);
    go_to_bunch(4);
    expect_dut(!ctx.ctx.run, "the run is stopped before the nibble size changes");
  endtask

  task automatic long_nibble();
    nibble_size = NSIZE_W'(NSIZE_MAX);
    set_scan_mode(1'b1);
    go_to_bunch(5);
    run_enable = 1'b1;
    go_to(1000, 3);
    pulse_flush();
    go_to((1 << NSIZE_MAX) - 1, LAST_BUNCH);
    pulse_step(16'hFFFF);
    go_to(0, 2);
    expect_dut(ctx.ctx.discard && stat.seq_scan.step == 16'hFFFF && !stat.seq_scan.uncertain,
               "a step on the last crossing of a 4096-orbit nibble acts at its boundary");
  endtask

  // BCR AND STROBE CASES
  task automatic wait_beam(input longint crossing);
    do @(negedge clk); while (!(beam_crossing == crossing && beam_phase == 0));
  endtask

  task automatic wait_beam_bunch(input int bunch);
    do @(negedge clk); while (!(beam_phase == 0 && beam_bunch == bunch));
  endtask

  // The block is reset with a new geometry. The first BCR sets the anomaly and the second is
  // adopted, so three orbits later the block follows the beam.
  task automatic restart_block(input int length, input int offset);
    synced        = 1'b0;
    beam_check    = 1'b0;
    bcr_follow    = 1'b0;
    run_enable    = 1'b0;
    scan_mode     = 1'b0;
    tag_held      = '0;
    nibble_size   = NSIZE_W'(NSIZE_SCAN_MIN);
    rst_n         = 1'b0;
    orbit_len_cfg = length;
    bc_offset_cfg = offset;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_beam(beam_crossing + 3 * length + 1);
    skip_from   = -1;
    skip_to     = -1;
    beam_errors = 0;
    beam_check  = 1'b1;
    clear_events();
  endtask

  // The strobe moves p cycles later for good and the first moved strobe is left out. The two
  // strobes after it fall in phase p with every strobe matched by a crossing, so the block holds
  // phase 11 and gains no crossing, whatever p.
  task automatic strobe_late_shift();
    longint shift;
    int     errors_before;
    restart_block(80, 40);
    run_enable = 1'b1;
    wait_beam(beam_crossing + 2 * 80);
    for (int p = 1; p < NUM_PHASES; p++) begin
      wait_beam_bunch(60);
      errors_before = beam_errors;
      shift = beam_crossing + 1;
      stretch_at[shift] = p;
      strobe_drop_at[shift+1] = 1'b1;
      skip_from = shift;
      skip_to = shift + 3;
      wait_beam(shift + 3 * 80);
      if (beam_errors != errors_before)
        $display("shift by %0d: %0d mismatches with the beam", p, beam_errors - errors_before);
    end
    expect_count(EV_STROBE, NUM_PHASES - 1);
    expect_count(EV_BCR_EARLY, 0);
    expect_count(EV_BCR_LATE, 0);
    expect_count(EV_BCR_MISSING, 0);
    expect_count(EV_BCR_JUMP, 0);
  endtask

  // The run starts at orbit start S, and the BCR expected just before S is missing. Its window
  // closes inside the run, so it sets the anomaly without an event, and the next BCR, two
  // crossings late in the run's second orbit, is adopted.
  task automatic bcr_missing_before_run(input bit two);
    longint start;
    restart_block(80, 0);
    wait_beam_bunch(10);
    start = beam_crossing + 70 + 80;
    bcr_drop_at[start-1] = 1'b1;
    if (two) bcr_drop_at[start-80-1] = 1'b1;
    bcr_drop_at[start+80-1] = 1'b1;
    bcr_extra_at[start+80+1] = 1'b1;
    wait_beam(start - 80 + 10);
    run_enable = 1'b1;
    wait_beam(start);
    expect_dut(ctx.ctx.run && ctx.ctx.restart, "the run starts at the planned orbit start");
    wait_beam(start + 4 * 80);
    expect_count(EV_BCR_EARLY, 0);
    expect_count(EV_BCR_LATE, 1);
    expect_count(EV_BCR_MISSING, 0);
    expect_count(EV_BCR_JUMP, 1);
  endtask

  // The BCR of a nibble's last orbit is missing, and two BCRs come early in the next restart orbit,
  // where neither can be adopted. Each raises its event with the tag of the restart orbit's nibble.
  task automatic two_early_bcrs_in_restart_orbit();
    longint restart;
    longint last_expect;
    longint next_expect;
    logic [NTAG_W-1:0] last_tag;
    logic [NTAG_W-1:0] next_tag;
    restart_block(100, 90);
    run_enable = 1'b1;
    do @(negedge clk); while (!(ctx.xing && ctx.ctx.run && ctx.ctx.restart && ctx.ctx.bunch == '0));
    restart = beam_crossing;
    last_expect = restart + 15 * 100 + 89;
    next_expect = restart + 16 * 100 + 89;
    bcr_drop_at[last_expect] = 1'b1;
    bcr_extra_at[next_expect-35] = 1'b0;
    bcr_extra_at[next_expect-5] = 1'b0;
    bcr_drop_at[next_expect] = 1'b1;
    wait_beam(last_expect);
    last_tag = ctx.ctx.tag;
    wait_beam(next_expect);
    next_tag = ctx.ctx.tag;
    expect_dut(ctx.ctx.restart && next_tag != last_tag, "the second BCR pair lies in a restart orbit");
    wait_beam(next_expect + 3 * 100);
    expect_count(EV_BCR_EARLY, 2);
    expect_count(EV_BCR_LATE, 0);
    expect_count(EV_BCR_MISSING, 1);
    expect_count(EV_BCR_JUMP, 0);
    expect_tags(EV_BCR_EARLY, next_tag);
    expect_tags(EV_BCR_MISSING, last_tag);
  endtask

  // MAIN
  initial begin
    rst_n             = 1'b0;
    tag_held          = '0;
    run_enable        = 1'b0;
    scan_mode         = 1'b1;
    nibble_size       = NSIZE_W'(NSIZE_SCAN_MIN);
    orbit_len_cfg     = ORBIT_LEN;
    bc_offset_cfg     = 0;
    bcr_follow        = 1'b1;
    beam_check        = 1'b0;
    fast.bcr          = 1'b0;
    fast.ecr          = 1'b0;
    fast.soft_reset   = 1'b0;
    fast.nibble_start = 1'b0;
    fast.scan_step    = 1'b0;
    fast.step         = '0;
    fast.flush        = 1'b0;
    stray_strobe      = 1'b0;
    errors            = 0;
    synced            = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Take the counters over once the first crossing has passed.
    repeat (3) wait_xing();
    model_bunch = int'(ctx.ctx.bunch);
    model_orbit = ctx.ctx.orbit;
    model_nibble = '1;
    model_orbit_in_nibble = 0;
    model_restart = 1'b0;
    model_discard = 1'b0;
    model_run = 1'b0;
    model_soft_reset = 1'b0;
    model_scan = 1'b1;
    model_uncertain = 1'b0;
    model_nib_uncertain = 1'b0;
    model_step = '0;
    model_flush_event = 1'b0;
    model_step_outside = 1'b0;
    model_mark = 1'b0;
    pend_ecr = 1'b0;
    pend_nstart = 1'b0;
    pend_sreset = 1'b0;
    pend_step = 1'b0;
    pend_step_number = '0;
    @(posedge clk);
    synced = 1'b1;

    $display("n = %0d", nibble_size);
    step_with_soft_reset_outside_run();
    step_outside_run();
    run_start_with_and_without_step();
    step_in_ordinary_orbit();
    step_in_restart_orbit();
    step_in_last_orbit(16'h0501, 7, 1'b0);
    step_in_last_orbit(16'h0502, LAST_BUNCH, 1'b0);
    step_in_last_orbit(16'h0503, 9, 1'b1);
    step_at_held_boundary();
    back_to_back_steps();
    replaced_step();
    step_with_soft_reset();
    flushes_around_step();
    step_after_marked_crossing();
    step_with_run_stop();
    scan_mode_off();
    $display("n = %0d", NSIZE_MAX);
    long_nibble();
    wait_orbits(2);

    if (cov_step_act == 0) fail("no step acted");
    if (cov_step_boundary < 3) fail("fewer than three steps acted at a boundary");
    if (cov_step_held_boundary == 0) fail("no step acted at a boundary with a held tag");
    if (cov_step_wait == 0) fail("no step waited for a held tag");
    if (cov_step_sreset == 0) fail("no step acted with a soft reset");
    if (cov_step_stop == 0) fail("no step acted with a run stop");
    if (cov_step_idle == 0) fail("no step acted outside a run");
    if (cov_step_run_start == 0) fail("no step acted with a run start");
    if (cov_step_outside < 3) fail("fewer than three steps acted outside a run");
    if (cov_open_uncertain == 0) fail("no nibble opened uncertain");
    if (cov_flush_event < 3) fail("fewer than three flushes raised an event");
    if (cov_step_after_mark < 2) fail("fewer than two steps met a marked crossing");
    $display("steps acted %0d, at a boundary %0d, waited %0d crossings", cov_step_act,
             cov_step_boundary, cov_step_wait);

    $display("strobe late by 1 to 11 cycles, first moved strobe missing");
    strobe_late_shift();
    $display("BCR missing before a run");
    bcr_missing_before_run(1'b0);
    bcr_missing_before_run(1'b1);
    $display("two early BCRs in a restart orbit");
    two_early_bcrs_in_restart_orbit();
    if (errors == 0) $display("RESULT: PASS tb_orbit_seq");
    else $display("RESULT: FAIL tb_orbit_seq with %0d errors", errors);
    $finish;
  end

endmodule
