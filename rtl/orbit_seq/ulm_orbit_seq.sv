// Phase, bunch, orbit and nibble counters with BCR checking, scan steps and the crossing context.
module ulm_orbit_seq (
    input logic clk,
    input logic rst_n,
    input logic bx_strobe,
    input logic [ulm_pkg::NUM_MAPS-1:0] tag_held,  // map of the tag not yet released
    ulm_fast_if.seq fast,
    ulm_cfg_if.unit cfg,
    ulm_ctx_if.seq ctx,
    ulm_err_if.src err,
    ulm_stat_if.seq stat
);
  import ulm_pkg::*;

  localparam int OFFSET_W = 20;  // orbit offset in a nibble, in event positions
  localparam int OIN_W = NSIZE_MAX + 1;

  typedef struct packed {
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    logic [NIBBLE_W-1:0] nibble;
    logic [OIN_W-1:0] orbit_in_nibble;
    logic restart;
    logic discard;
    logic run;
    logic nib_bad;
  } count_t;

  localparam int COUNT_W = $bits(count_t);

  // The nibble number starts one below zero, so the first run starts nibble 0.
  localparam count_t COUNT_RESET = '{nibble: '1, default: '0};

  // PHASE
  logic [PHASE_W-1:0] phase;
  logic               locked;
  logic               xing;
  logic               cross_end;
  logic               strobe_first;

  ulm_orbit_phase u_phase (
      .clk         (clk),
      .rst_n       (rst_n),
      .bx_strobe   (bx_strobe),
      .phase       (phase),
      .locked      (locked),
      .xing        (xing),
      .cross_end   (cross_end),
      .strobe_first(strobe_first)
  );

  // TRIPLICATED COUNTERS
  count_t count_q;
  count_t count_d;
  logic [COUNT_W-1:0] count_copy[3];

  for (genvar i = 0; i < 3; i++) begin : g_count
    ulm_tmr_copy #(
        .WIDTH(COUNT_W),
        .RESET(COUNT_RESET)
    ) u_copy (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (count_d),
        .q    (count_copy[i])
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Copy disagreement is outvoted and rewritten here, nothing else is done with it.
  ulm_vote3 #(
      .WIDTH(COUNT_W)
  ) u_vote (
      .a       (count_copy[0]),
      .b       (count_copy[1]),
      .c       (count_copy[2]),
      .y       (count_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ORBIT GEOMETRY
  // Configuration only changes while the run is stopped, so it is taken through register stages
  // to keep the modulo arithmetic off the crossing-end path.
  localparam logic [LEN_W-1:0] SLOTS_LEN = LEN_W'(NUM_SLOTS);
  localparam int MOD_STEP_BITS = 2;  // offset bits reduced per cycle
  localparam int MOD_STEPS = BUNCH_W / MOD_STEP_BITS;
  localparam int MOD_COUNT_W = $clog2(MOD_STEPS + 1);

  typedef struct packed {
    logic [LEN_W-1:0] orbit_len;
    logic [LEN_W-1:0] half_len;
    logic [LEN_W-1:0] expect_bunch;
    logic [LEN_W-1:0] close_bunch;
    logic [OIN_W-1:0] nibble_last;
  } geom_t;

  localparam geom_t GEOM_RESET = '{
      orbit_len: SLOTS_LEN,
      half_len: SLOTS_LEN >> 1,
      expect_bunch: SLOTS_LEN - 1'b1,
      close_bunch: '0,
      nibble_last: '0
  };

  geom_t            geom_q;
  geom_t            geom_d;
  logic [LEN_W-1:0] orbit_len;
  logic [LEN_W-1:0] half_len;
  logic [LEN_W-1:0] offset_mod;
  logic [LEN_W-1:0] expect_bunch;
  logic [LEN_W-1:0] close_bunch;
  logic [OIN_W-1:0] nibble_last;
  logic [LEN_W-1:0] len_in;
  logic [LEN_W-1:0] expect_in;
  logic [LEN_W-1:0] close_sum;

  // The bunch counter wraps at min(L, NUM_SLOTS), and L = 0 leaves every crossing at bunch 0.
  always_comb begin
    if (cfg.cfg.orbit_len == '0) len_in = LEN_W'(1);
    else if (cfg.cfg.orbit_len > SLOTS_LEN) len_in = SLOTS_LEN;
    else len_in = cfg.cfg.orbit_len;
  end

  assign expect_in = (offset_mod == '0) ? orbit_len - 1'b1 : offset_mod - 1'b1;
  assign close_sum = expect_in + half_len;

  always_comb begin
    geom_d.orbit_len    = len_in;
    geom_d.half_len     = len_in >> 1;
    geom_d.nibble_last  = (OIN_W'(1) << cfg.cfg.nibble_size) - 1'b1;
    geom_d.expect_bunch = expect_in;
    geom_d.close_bunch  = (close_sum >= orbit_len) ? close_sum - orbit_len : close_sum;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(geom_t)),
      .RESET(GEOM_RESET)
  ) u_geom (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (geom_d),
      .q       (geom_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign orbit_len    = geom_q.orbit_len;
  assign half_len     = geom_q.half_len;
  assign expect_bunch = geom_q.expect_bunch;
  assign close_bunch  = geom_q.close_bunch;
  assign nibble_last  = geom_q.nibble_last;

  // BC OFFSET MODULO
  // Long division by the orbit length, two offset bits per cycle, restarted on any change.
  typedef struct packed {
    logic [BUNCH_W-1:0]     offset;  // offset being divided
    logic [LEN_W-1:0]       len;
    logic [BUNCH_W-1:0]     bits;    // offset bits not yet shifted in
    logic [LEN_W-1:0]       rem;
    logic [MOD_COUNT_W-1:0] left;
    logic [LEN_W-1:0]       result;
  } mod_t;

  localparam mod_t MOD_RESET = '{len: SLOTS_LEN, default: '0};

  mod_t             mod_q;
  mod_t             mod_d;
  logic [LEN_W-1:0] mod_rem_next;

  always_comb begin
    mod_rem_next = mod_q.rem;
    for (int i = 0; i < MOD_STEP_BITS; i++) begin
      mod_rem_next = {mod_rem_next[LEN_W-2:0], mod_q.bits[BUNCH_W-1-i]};
      if (mod_rem_next >= mod_q.len) mod_rem_next = mod_rem_next - mod_q.len;
    end
  end

  always_comb begin
    mod_d = mod_q;
    if (cfg.cfg.bc_offset != mod_q.offset || len_in != mod_q.len) begin
      mod_d.offset = cfg.cfg.bc_offset;
      mod_d.len    = len_in;
      mod_d.bits   = cfg.cfg.bc_offset;
      mod_d.rem    = '0;
      mod_d.left   = MOD_COUNT_W'(MOD_STEPS);
    end else if (mod_q.left != '0) begin
      mod_d.bits = mod_q.bits << MOD_STEP_BITS;
      mod_d.rem  = mod_rem_next;
      mod_d.left = mod_q.left - 1'b1;
    end else begin
      mod_d.result = mod_q.rem;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(mod_t)),
      .RESET(MOD_RESET)
  ) u_mod (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (mod_d),
      .q       (mod_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign offset_mod = mod_q.result;

  // CROSSING PLAN
  // The counters hold for at least ten cycles before a crossing ends, so everything derived
  // from them alone is registered here and settled when the crossing ends.
  typedef struct packed {
    logic [BUNCH_W-1:0]  bunch_inc;
    logic                orbit_last;
    logic                nibble_end;
    logic                at_expect;
    logic                at_close;
    logic                on_time;
    logic                late;
    logic                early;
    logic [ORBIT_W-1:0]  orbit_inc;
    logic [NIBBLE_W-1:0] nibble_inc;
  } plan_t;

  plan_t            plan_q;
  plan_t            plan_d;
  logic [LEN_W-1:0] bunch_wide;
  logic [LEN_W-1:0] bunch_inc;
  logic [LEN_W-1:0] delta_diff;
  logic [LEN_W-1:0] delta;

  assign bunch_wide = LEN_W'(count_q.bunch);
  assign bunch_inc  = bunch_wide + 1'b1;
  assign delta_diff = bunch_wide - expect_bunch;
  assign delta      = (bunch_wide >= expect_bunch) ? delta_diff : delta_diff + orbit_len;

  always_comb begin
    plan_d.bunch_inc  = BUNCH_W'(bunch_inc);
    plan_d.orbit_last = (bunch_inc >= orbit_len);
    plan_d.nibble_end = (count_q.orbit_in_nibble >= nibble_last);
    plan_d.at_expect  = (bunch_wide == expect_bunch);
    plan_d.at_close   = (bunch_wide == close_bunch);
    plan_d.on_time    = (delta == '0);
    plan_d.late       = (delta != '0) && (delta <= half_len);
    plan_d.early      = (delta > half_len);
    plan_d.orbit_inc  = count_q.orbit + 1'b1;
    plan_d.nibble_inc = count_q.nibble + 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(plan_t))
  ) u_plan (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (plan_d),
      .q       (plan_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // COMMANDS IN THIS CROSSING
  typedef struct packed {
    logic first_cross;  // the crossing after lock, which keeps the reset counts
    logic bcr_seen;
    logic strobe_pend;
    logic ecr;
    logic nstart;
    logic sreset;
    logic soft_reset;   // context pulse
  } pend_t;

  localparam pend_t PEND_RESET = '{first_cross: 1'b1, default: '0};

  pend_t pend_q;
  pend_t pend_d;
  logic  bcr_seen;
  logic  ecr_pend;
  logic  nstart_pend;
  logic  sreset_pend;
  logic  strobe_pend;
  logic  first_cross;
  logic  act_now;
  logic  soft_reset_next;

  logic           step_pend;
  logic           step_outside;
  logic           flush_event;
  ulm_scan_word_t open_scan;
  ulm_scan_word_t scan_status;

  // A BCR pulse in the last cycle of a crossing still belongs to that crossing, and a command
  // that arrives in the cycle where pending commands act is kept for the next orbit.
  always_comb begin
    pend_d = pend_q;
    if (cross_end) begin
      pend_d.bcr_seen    = 1'b0;
      pend_d.strobe_pend = 1'b0;
      pend_d.first_cross = 1'b0;
    end else begin
      if (fast.bcr && locked) pend_d.bcr_seen = 1'b1;
      if (strobe_first) pend_d.strobe_pend = 1'b1;
    end

    if (fast.ecr) pend_d.ecr = 1'b1;
    else if (cross_end && act_now) pend_d.ecr = 1'b0;
    if (fast.nibble_start) pend_d.nstart = 1'b1;
    else if (cross_end && act_now) pend_d.nstart = 1'b0;
    if (fast.soft_reset) pend_d.sreset = 1'b1;
    else if (cross_end && act_now) pend_d.sreset = 1'b0;

    pend_d.soft_reset = cross_end && soft_reset_next;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(pend_t)),
      .RESET(PEND_RESET)
  ) u_pend (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pend_d),
      .q       (pend_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign bcr_seen    = pend_q.bcr_seen;
  assign strobe_pend = pend_q.strobe_pend;
  assign ecr_pend    = pend_q.ecr;
  assign nstart_pend = pend_q.nstart;
  assign sreset_pend = pend_q.sreset;
  assign first_cross = pend_q.first_cross;

  // BCR CHECK
  // A BCR frame is its opcode alone, so at most one BCR falls in every OPCODE_W crossings and the
  // early window before an expected position holds at most EARLY_MAX of them. The early counts
  // saturate there, which only a BCR source faster than the command line can reach.
  localparam int EARLY_MAX = (NUM_SLOTS / 2 + OPCODE_W - 1) / OPCODE_W;
  localparam int EARLY_W = $clog2(EARLY_MAX + 1);
  localparam logic [EARLY_W:0] EARLY_TOP = (EARLY_W + 1)'(EARLY_MAX);

  typedef struct packed {
    logic               found_cur;
    logic               found_next;
    logic               expect_valid;
    logic               expect_run;
    logic [NTAG_W-1:0]  expect_tag;
    logic [31:0]        expect_pos;
    logic [EARLY_W-1:0] early_pend;  // early BCRs in a run against the next expected position
    logic [EARLY_W-1:0] early_left;  // their events not yet raised
    logic [NTAG_W-1:0]  early_tag;
    logic [31:0]        early_pos;   // first early BCR pending
    logic               anomaly;
  } check_t;

  check_t               check_q;
  check_t               check_d;
  logic                 bcr_now;
  logic                 strobe_now;
  logic                 on_time;
  logic                 is_late;
  logic                 is_early;
  logic                 at_expect;
  logic                 at_close;
  logic                 defer;
  logic                 adopt;
  logic                 missing;
  logic                 early_start;
  logic   [  EARLY_W:0] early_total;
  logic   [EARLY_W-1:0] early_merged;
  logic                 flag_early;
  logic                 flag_early_adopt;
  logic                 flag_late;
  logic                 flag_missing;
  logic                 flag_jump;
  logic                 flag_strobe;
  logic   [ NTAG_W-1:0] early_tag;
  logic   [       31:0] here_pos;

  assign bcr_now = locked && (bcr_seen || fast.bcr);
  assign strobe_now = strobe_pend || strobe_first;
  assign here_pos = {OFFSET_W'(count_q.orbit_in_nibble), count_q.bunch};
  assign at_expect = plan_q.at_expect;
  assign at_close = plan_q.at_close;
  assign on_time = bcr_now && plan_q.on_time;
  assign is_late = bcr_now && plan_q.late;
  assign is_early = bcr_now && plan_q.early;

  // An adoption is deferred while the flywheel count puts the next crossing in a restart orbit.
  // An on-time BCR would not move the count, so it ends the anomaly instead.
  assign adopt = bcr_now && check_q.anomaly && !on_time && !defer;
  // The run bit of the expected position gates only the missing event. A missing BCR sets the
  // anomaly in or out of a run.
  assign missing = at_close && check_q.expect_valid && !check_q.found_cur && !is_late && !on_time;
  assign flag_late = is_late && count_q.run;
  assign flag_missing = missing && check_q.expect_run;
  assign flag_jump = adopt && count_q.run;
  assign flag_strobe = strobe_now && count_q.run;

  // Early BCRs wait for their expected crossing, so that they carry the tag of that nibble. From
  // there one event leaves per crossing, with that tag held, until every pending BCR has had its
  // own. An adoption moves the count past the expected crossing, so the pending BCRs start there
  // with the adopting crossing's tag, and the adopted BCR raises its own early flag at once. One
  // crossing per pending BCR ends the events long before the L/2 crossings in which a late BCR can
  // still be charged to the same nibble.
  assign early_start = (at_expect || adopt) && check_q.early_pend != '0;
  assign early_total = {1'b0, check_q.early_left} + {1'b0, check_q.early_pend};
  assign early_merged = (early_total > EARLY_TOP) ? EARLY_W'(EARLY_MAX - 1) :
      EARLY_W'(early_total - 1'b1);
  assign flag_early = (check_q.early_left != '0) || early_start;
  assign early_tag = (check_q.early_left != '0) ? check_q.early_tag : count_q.nibble[NTAG_W-1:0];
  assign flag_early_adopt = adopt && is_early && count_q.run;

  always_comb begin
    check_d = check_q;
    if (cross_end) begin
      if (flag_early) check_d.early_tag = early_tag;
      if (early_start) begin
        check_d.early_pend = '0;
        check_d.early_left = early_merged;
      end else if (flag_early) begin
        check_d.early_left = check_q.early_left - 1'b1;
      end
    end

    if (cross_end && adopt) begin
      check_d.found_cur    = 1'b1;
      check_d.found_next   = 1'b0;
      check_d.expect_valid = 1'b1;
      check_d.expect_run   = count_q.run;
      check_d.expect_tag   = count_q.nibble[NTAG_W-1:0];
      check_d.expect_pos   = here_pos;
      check_d.anomaly      = 1'b0;
    end else if (cross_end) begin
      if (at_expect) begin
        check_d.found_cur    = check_q.found_next || on_time;
        check_d.found_next   = 1'b0;
        check_d.expect_valid = 1'b1;
        check_d.expect_run   = count_q.run;
        check_d.expect_tag   = count_q.nibble[NTAG_W-1:0];
        check_d.expect_pos   = here_pos;
      end else if (is_late) begin
        check_d.found_cur = 1'b1;
      end else if (is_early) begin
        check_d.found_next = 1'b1;
      end

      if (is_early && count_q.run && check_q.early_pend != EARLY_W'(EARLY_MAX)) begin
        check_d.early_pend = check_q.early_pend + 1'b1;
        if (check_q.early_pend == '0) check_d.early_pos = here_pos;
      end

      if (is_early || is_late || missing) check_d.anomaly = 1'b1;
      else if (on_time) check_d.anomaly = 1'b0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(check_t))
  ) u_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (check_d),
      .q       (check_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // NEXT CROSSING
  logic               orbit_start;
  logic               boundary;
  logic               run_change;
  logic               run_start;
  logic               new_nibble;
  logic [BUNCH_W-1:0] bunch_next;
  logic               restart_ahead;
  logic               mark_now;
  logic               held_open;
  logic               tag_wait;

  // A nibble start, step or run start that would reopen a held tag waits with every pending
  // command. A soft reset frees every held map, so it never waits. A boundary ignores the wait.
  assign held_open = tag_held[plan_q.nibble_inc[NTAG_W-1:0]];
  assign tag_wait = held_open && cfg.ctrl.run_enable && !sreset_pend &&
      (!count_q.run || nstart_pend || step_pend);

  // Restart orbit by the flywheel count, for the adoption deferral
  assign restart_ahead = (plan_q.nibble_end && count_q.run) || (!first_cross &&
      cfg.ctrl.run_enable && !tag_wait &&
      (!count_q.run || nstart_pend || sreset_pend || step_pend));
  // The last crossing of a restart orbit defers too, or the jump would send the count back into it.
  assign defer = (count_q.restart && count_q.run) || (plan_q.orbit_last && restart_ahead);

  // A jump or strobe mismatch is known only after its crossing has left with its context, so the
  // mark goes to the next crossing. An orbit start right after a marked crossing therefore neither
  // ends the nibble nor lets a command act, and the marked nibble runs to the next orbit start.
  assign mark_now = flag_jump || flag_strobe;
  assign bunch_next = adopt ? BUNCH_W'(offset_mod) : (plan_q.orbit_last ? '0 : plan_q.bunch_inc);
  assign orbit_start = (bunch_next == '0);
  assign boundary = orbit_start && plan_q.nibble_end && count_q.run && !mark_now;
  assign run_change = (cfg.ctrl.run_enable != count_q.run);
  // A pending step turns a boundary into a command orbit start, where the ended nibble is
  // abandoned and every pending command acts with the step.
  assign act_now = orbit_start && !mark_now && !first_cross &&
      (boundary ? step_pend : !tag_wait &&
      (ecr_pend || nstart_pend || sreset_pend || run_change || step_pend));
  assign run_start = act_now && run_change && cfg.ctrl.run_enable;
  // Outside a run there are no nibbles, and a run stop wins over a nibble start, step or soft
  // reset, also at a boundary where a step acts.
  assign new_nibble = (boundary && !(act_now && !cfg.ctrl.run_enable)) ||
      (act_now && !boundary && (run_start || (count_q.run && cfg.ctrl.run_enable &&
      (nstart_pend || sreset_pend || step_pend))));
  assign soft_reset_next = act_now && sreset_pend;

  always_comb begin
    count_d = count_q;
    if (cross_end && !first_cross) begin
      count_d.bunch = bunch_next;
      if (orbit_start) count_d.orbit = (act_now && ecr_pend) ? '0 : plan_q.orbit_inc;
      if (act_now) count_d.run = cfg.ctrl.run_enable;
      if (new_nibble) begin
        count_d.nibble          = plan_q.nibble_inc;
        count_d.orbit_in_nibble = '0;
        count_d.restart         = 1'b1;
        count_d.discard         = !boundary || step_pend;
        count_d.nib_bad         = 1'b0;
      end else if (orbit_start) begin
        count_d.orbit_in_nibble = count_q.orbit_in_nibble + 1'b1;
        count_d.restart         = 1'b0;
        count_d.discard         = 1'b0;
      end
      if (mark_now) count_d.nib_bad = 1'b1;
    end else if (cross_end) begin
      count_d.restart = 1'b1;
      count_d.discard = 1'b1;
    end
  end

  // SCAN STEP
  ulm_orbit_scan u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .scan_mode   (cfg.cfg.scan_mode),
      .scan_step   (fast.scan_step),
      .step_in     (fast.step),
      .flush       (fast.flush),
      .run         (count_q.run),
      .cross_end   (cross_end),
      .act_now     (act_now),
      .step_clear  (run_start || soft_reset_next),
      .nibble_open (!first_cross && new_nibble),
      .step_pend   (step_pend),
      .step_outside(step_outside),
      .flush_event (flush_event),
      .open_word   (open_scan),
      .status      (scan_status)
  );

  // CONTEXT
  assign ctx.soft_reset  = pend_q.soft_reset;
  assign ctx.phase       = phase;
  assign ctx.xing        = xing;
  assign ctx.ctx.bunch   = count_q.bunch;
  assign ctx.ctx.orbit   = count_q.orbit;
  assign ctx.ctx.tag     = count_q.nibble[NTAG_W-1:0];
  assign ctx.ctx.restart = count_q.restart;
  assign ctx.ctx.discard = count_q.discard;
  assign ctx.ctx.run     = count_q.run;
  assign ctx.ctx.nib_bad = count_q.nib_bad;

  assign stat.seq_idle         = !count_q.run;
  assign stat.seq_locked       = locked;
  assign stat.seq_run          = count_q.run;
  assign stat.seq_scan         = scan_status;
  assign stat.seq_step_outside = step_outside;

  // EVENT SLOTS
  // The scan opening has a higher slot than the nibble opening, so it leaves after it.
  typedef enum logic [3:0] {
    SLOT_OPEN        = 4'd0,
    SLOT_STROBE      = 4'd1,
    SLOT_JUMP        = 4'd2,
    SLOT_EARLY       = 4'd3,
    SLOT_LATE        = 4'd4,
    SLOT_MISSING     = 4'd5,
    SLOT_EARLY_ADOPT = 4'd6,
    SLOT_SCAN_OPEN   = 4'd7,
    SLOT_UNCERTAIN   = 4'd8
  } slot_e;

  localparam int NUM_EV_SLOTS = 9;

  logic           [NUM_EV_SLOTS-1:0] slot_valid;
  ulm_event_t                        slot_ev          [NUM_EV_SLOTS];
  logic           [NUM_EV_SLOTS-1:0] slot_push;
  ulm_event_t                        push_ev          [NUM_EV_SLOTS];
  logic           [NUM_EV_SLOTS-1:0] slot_pop;
  logic           [NUM_EV_SLOTS-1:0] slot_load;
  logic           [      NTAG_W-1:0] count_tag;
  logic           [      NTAG_W-1:0] open_tag;
  logic           [    NIBBLE_W-1:0] open_nibble;
  logic           [     ORBIT_W-1:0] open_orbit;
  logic                              open_at_boundary;

  // The event fields are taken from registers alone, so the strobe reaches only the valid bits. A
  // nibble opens only at an orbit start that carries no mark, where the pending commands act
  // unless the nibble ends there without a step. A marked crossing never opens a nibble, so the
  // next crossing keeps its tag.
  assign count_tag        = count_q.nibble[NTAG_W-1:0];
  assign open_nibble      = plan_q.nibble_inc;
  assign open_tag         = plan_q.nibble_inc[NTAG_W-1:0];
  assign open_at_boundary = plan_q.nibble_end && count_q.run && !step_pend;
  assign open_orbit       = (ecr_pend && !open_at_boundary) ? '0 : plan_q.orbit_inc;

  always_comb begin
    slot_push = '0;
    for (int i = 0; i < NUM_EV_SLOTS; i++) push_ev[i] = '0;

    // Strobe and jump flags carry the tag of the next crossing, BCR flags that of their expected
    // position.
    slot_push[SLOT_OPEN] = cross_end && !first_cross && new_nibble;
    push_ev[SLOT_OPEN] = '{EV_NIB_OPEN, open_tag, open_nibble, open_orbit};

    slot_push[SLOT_STROBE] = cross_end && !first_cross && flag_strobe;
    push_ev[SLOT_STROBE] = '{EV_STROBE, count_tag, '0, here_pos};

    slot_push[SLOT_JUMP] = cross_end && !first_cross && flag_jump;
    push_ev[SLOT_JUMP] = '{EV_BCR_JUMP, count_tag, '0, here_pos};

    slot_push[SLOT_EARLY] = cross_end && !first_cross && flag_early;
    push_ev[SLOT_EARLY] = '{EV_BCR_EARLY, early_tag, '0, check_q.early_pos};

    slot_push[SLOT_LATE] = cross_end && !first_cross && flag_late;
    push_ev[SLOT_LATE] = '{EV_BCR_LATE, check_q.expect_tag, '0, here_pos};

    slot_push[SLOT_MISSING] = cross_end && !first_cross && flag_missing;
    push_ev[SLOT_MISSING] = '{EV_BCR_MISSING, check_q.expect_tag, '0, check_q.expect_pos};

    slot_push[SLOT_EARLY_ADOPT] = cross_end && !first_cross && flag_early_adopt;
    push_ev[SLOT_EARLY_ADOPT] = '{EV_BCR_EARLY, count_tag, '0, here_pos};

    slot_push[SLOT_SCAN_OPEN] = cross_end && !first_cross && new_nibble && cfg.cfg.scan_mode;
    push_ev[SLOT_SCAN_OPEN] = '{EV_SCAN_OPEN, open_tag, open_scan, '0};

    slot_push[SLOT_UNCERTAIN] = cross_end && !first_cross && flush_event;
    push_ev[SLOT_UNCERTAIN] = '{EV_STEP_UNCERTAIN, count_tag, '0, '0};
  end

  always_comb begin
    slot_pop = '0;
    for (int i = 0; i < NUM_EV_SLOTS; i++) begin
      if (slot_valid[i] && slot_pop == '0) slot_pop[i] = 1'b1;
    end
  end

  // Only the valid bits are triplicated. An event waits here for at most nine cycles.
  logic [NUM_EV_SLOTS-1:0] slot_valid_d;

  always_comb begin
    slot_valid_d = slot_valid;
    for (int i = 0; i < NUM_EV_SLOTS; i++) begin
      if (slot_push[i]) slot_valid_d[i] = 1'b1;
      else if (slot_pop[i]) slot_valid_d[i] = 1'b0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH(NUM_EV_SLOTS)
  ) u_slot_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (slot_valid_d),
      .q       (slot_valid),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A free slot follows its event fields in every cycle, and a valid one holds them. The code of a
  // slot is fixed and only the two openings carry a, so the stored fields are the tag and b of
  // every slot and a of the openings. They and the output register are triplicated, so one upset
  // neither changes an event nor charges it to another nibble.
  typedef struct packed {
    logic [NTAG_W-1:0] tag;
    logic [31:0]       b;
  } slot_field_t;

  typedef struct packed {
    logic [31:0]                    open_a;
    logic [31:0]                    scan_a;
    slot_field_t [NUM_EV_SLOTS-1:0] field;
  } slot_store_t;

  slot_store_t slot_store_d;
  slot_store_t slot_store_q;

  function automatic ulm_ev_e slot_code(input slot_e slot);
    case (slot)
      SLOT_OPEN:      return EV_NIB_OPEN;
      SLOT_STROBE:    return EV_STROBE;
      SLOT_JUMP:      return EV_BCR_JUMP;
      SLOT_LATE:      return EV_BCR_LATE;
      SLOT_MISSING:   return EV_BCR_MISSING;
      SLOT_SCAN_OPEN: return EV_SCAN_OPEN;
      SLOT_UNCERTAIN: return EV_STEP_UNCERTAIN;
      default:        return EV_BCR_EARLY;
    endcase
  endfunction

  assign slot_load = ~slot_valid | slot_pop;

  always_comb begin
    slot_store_d = slot_store_q;
    if (slot_load[SLOT_OPEN]) slot_store_d.open_a = push_ev[SLOT_OPEN].a;
    if (slot_load[SLOT_SCAN_OPEN]) slot_store_d.scan_a = push_ev[SLOT_SCAN_OPEN].a;
    for (int i = 0; i < NUM_EV_SLOTS; i++) begin
      if (slot_load[i]) begin
        slot_store_d.field[i].tag = push_ev[i].tag;
        slot_store_d.field[i].b   = push_ev[i].b;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(slot_store_t))
  ) u_slot_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (slot_store_d),
      .q       (slot_store_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int i = 0; i < NUM_EV_SLOTS; i++) begin
      slot_ev[i] = '{
          code: slot_code(slot_e'(i)),
          tag: slot_store_q.field[i].tag,
          a: 32'd0,
          b: slot_store_q.field[i].b
      };
      if (slot_e'(i) == SLOT_OPEN) slot_ev[i].a = slot_store_q.open_a;
      if (slot_e'(i) == SLOT_SCAN_OPEN) slot_ev[i].a = slot_store_q.scan_a;
      // The scan events carry no b, so the stored b of their slots is never read.
      if (slot_e'(i) == SLOT_SCAN_OPEN || slot_e'(i) == SLOT_UNCERTAIN) slot_ev[i].b = 32'd0;
    end
  end

  // EVENT OUTPUT
  typedef struct packed {
    logic       valid;
    ulm_event_t ev;
  } event_out_t;

  event_out_t event_out_d;
  event_out_t event_out_q;

  always_comb begin
    event_out_d.valid = slot_pop != '0;
    event_out_d.ev    = '0;
    for (int i = 0; i < NUM_EV_SLOTS; i++) begin
      if (slot_pop[i]) event_out_d.ev = slot_ev[i];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(event_out_t))
  ) u_event_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (event_out_d),
      .q       (event_out_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign err.valid = event_out_q.valid;
  assign err.ev    = event_out_q.ev;

endmodule
