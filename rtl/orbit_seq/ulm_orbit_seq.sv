// Phase, bunch, orbit and nibble counters with BCR checking and the crossing context.
module ulm_orbit_seq (
    input logic clk,
    input logic rst_n,
    input logic bx_strobe,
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orbit_len    <= SLOTS_LEN;
      half_len     <= SLOTS_LEN >> 1;
      nibble_last  <= '0;
      expect_bunch <= SLOTS_LEN - 1'b1;
      close_bunch  <= '0;
    end else begin
      orbit_len    <= len_in;
      half_len     <= len_in >> 1;
      nibble_last  <= (OIN_W'(1) << cfg.cfg.nibble_size) - 1'b1;
      expect_bunch <= expect_in;
      close_bunch  <= (close_sum >= orbit_len) ? close_sum - orbit_len : close_sum;
    end
  end

  // BC OFFSET MODULO
  // Long division by the orbit length, two offset bits per cycle, restarted on any change.
  logic [BUNCH_W-1:0] mod_offset;
  logic [LEN_W-1:0] mod_len;
  logic [BUNCH_W-1:0] mod_bits;  // offset bits not yet shifted in
  logic [LEN_W-1:0] mod_rem;
  logic [LEN_W-1:0] mod_rem_next;
  logic [MOD_COUNT_W-1:0] mod_left;

  always_comb begin
    mod_rem_next = mod_rem;
    for (int i = 0; i < MOD_STEP_BITS; i++) begin
      mod_rem_next = {mod_rem_next[LEN_W-2:0], mod_bits[BUNCH_W-1-i]};
      if (mod_rem_next >= mod_len) mod_rem_next = mod_rem_next - mod_len;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mod_offset <= '0;
      mod_len    <= SLOTS_LEN;
      mod_bits   <= '0;
      mod_rem    <= '0;
      mod_left   <= '0;
      offset_mod <= '0;
    end else if (cfg.cfg.bc_offset != mod_offset || len_in != mod_len) begin
      mod_offset <= cfg.cfg.bc_offset;
      mod_len    <= len_in;
      mod_bits   <= cfg.cfg.bc_offset;
      mod_rem    <= '0;
      mod_left   <= MOD_COUNT_W'(MOD_STEPS);
    end else if (mod_left != '0) begin
      mod_bits <= mod_bits << MOD_STEP_BITS;
      mod_rem  <= mod_rem_next;
      mod_left <= mod_left - 1'b1;
    end else begin
      offset_mod <= mod_rem;
    end
  end

  // CROSSING PLAN
  // The counters hold for at least ten cycles before a crossing ends, so everything derived
  // from them alone is registered here and settled when the crossing ends.
  logic [   LEN_W-1:0] bunch_wide;
  logic [   LEN_W-1:0] bunch_inc;
  logic [   LEN_W-1:0] delta_diff;
  logic [   LEN_W-1:0] delta;
  logic [ BUNCH_W-1:0] plan_bunch_inc;
  logic                plan_orbit_last;
  logic                plan_nibble_end;
  logic                plan_at_expect;
  logic                plan_at_close;
  logic                plan_on_time;
  logic                plan_late;
  logic                plan_early;
  logic [ ORBIT_W-1:0] plan_orbit_inc;
  logic [NIBBLE_W-1:0] plan_nibble_inc;

  assign bunch_wide = LEN_W'(count_q.bunch);
  assign bunch_inc  = bunch_wide + 1'b1;
  assign delta_diff = bunch_wide - expect_bunch;
  assign delta      = (bunch_wide >= expect_bunch) ? delta_diff : delta_diff + orbit_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_bunch_inc  <= '0;
      plan_orbit_last <= 1'b0;
      plan_nibble_end <= 1'b0;
      plan_at_expect  <= 1'b0;
      plan_at_close   <= 1'b0;
      plan_on_time    <= 1'b0;
      plan_late       <= 1'b0;
      plan_early      <= 1'b0;
      plan_orbit_inc  <= '0;
      plan_nibble_inc <= '0;
    end else begin
      plan_bunch_inc  <= BUNCH_W'(bunch_inc);
      plan_orbit_last <= (bunch_inc >= orbit_len);
      plan_nibble_end <= (count_q.orbit_in_nibble >= nibble_last);
      plan_at_expect  <= (bunch_wide == expect_bunch);
      plan_at_close   <= (bunch_wide == close_bunch);
      plan_on_time    <= (delta == '0);
      plan_late       <= (delta != '0) && (delta <= half_len);
      plan_early      <= (delta > half_len);
      plan_orbit_inc  <= count_q.orbit + 1'b1;
      plan_nibble_inc <= count_q.nibble + 1'b1;
    end
  end

  // COMMANDS IN THIS CROSSING
  logic bcr_seen;
  logic ecr_pend;
  logic nstart_pend;
  logic sreset_pend;
  logic strobe_pend;
  logic act_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bcr_seen    <= 1'b0;
      strobe_pend <= 1'b0;
    end else if (cross_end) begin
      bcr_seen    <= 1'b0;
      strobe_pend <= 1'b0;
    end else begin
      if (fast.bcr && locked) bcr_seen <= 1'b1;
      if (strobe_first) strobe_pend <= 1'b1;
    end
  end

  // A command that arrives in the cycle where pending commands act is kept for the next orbit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecr_pend    <= 1'b0;
      nstart_pend <= 1'b0;
      sreset_pend <= 1'b0;
    end else begin
      if (fast.ecr) ecr_pend <= 1'b1;
      else if (cross_end && act_now) ecr_pend <= 1'b0;
      if (fast.nibble_start) nstart_pend <= 1'b1;
      else if (cross_end && act_now) nstart_pend <= 1'b0;
      if (fast.soft_reset) sreset_pend <= 1'b1;
      else if (cross_end && act_now) sreset_pend <= 1'b0;
    end
  end

  // BCR CHECK
  logic              bcr_now;
  logic              strobe_now;
  logic              on_time;
  logic              is_late;
  logic              is_early;
  logic              at_expect;
  logic              at_close;
  logic              found_cur;
  logic              found_next;
  logic              expect_valid;
  logic              expect_run;
  logic [NTAG_W-1:0] expect_tag;
  logic [      31:0] expect_pos;
  logic              early_pend;
  logic              early_run;
  logic [      31:0] early_pos;
  logic              anomaly;
  logic              defer;
  logic              adopt;
  logic              flag_early;
  logic              flag_early_adopt;
  logic              flag_late;
  logic              flag_missing;
  logic              flag_jump;
  logic              flag_strobe;
  logic [      31:0] here_pos;

  // A BCR pulse in the last cycle of a crossing still belongs to that crossing.
  assign bcr_now = locked && (bcr_seen || fast.bcr);
  assign strobe_now = strobe_pend || strobe_first;
  assign here_pos = {OFFSET_W'(count_q.orbit_in_nibble), count_q.bunch};
  assign at_expect = plan_at_expect;
  assign at_close = plan_at_close;
  assign on_time = bcr_now && plan_on_time;
  assign is_late = bcr_now && plan_late;
  assign is_early = bcr_now && plan_early;

  // An adoption is deferred while the flywheel count puts the next crossing in a restart orbit.
  // An on-time BCR would not move the count, so it ends the anomaly instead.
  assign adopt = bcr_now && anomaly && !on_time && !defer;
  assign flag_late = is_late && count_q.run;
  assign flag_missing = at_close && expect_valid && !found_cur && !is_late && !on_time && expect_run;
  assign flag_jump = adopt && count_q.run;
  assign flag_strobe = strobe_now && count_q.run;

  // An early flag waits for its expected crossing, so that it carries the tag of that nibble. The
  // adopting BCR moves the count past that crossing, so its own early flag is raised at once.
  assign flag_early = early_pend && (at_expect || adopt) && early_run;
  assign flag_early_adopt = adopt && is_early && count_q.run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_cur    <= 1'b0;
      found_next   <= 1'b0;
      expect_valid <= 1'b0;
      expect_run   <= 1'b0;
      expect_tag   <= '0;
      expect_pos   <= '0;
      early_pend   <= 1'b0;
      early_run    <= 1'b0;
      early_pos    <= '0;
      anomaly      <= 1'b0;
    end else if (cross_end) begin
      if (adopt) begin
        found_cur    <= 1'b1;
        found_next   <= 1'b0;
        expect_valid <= 1'b1;
        expect_run   <= count_q.run;
        expect_tag   <= count_q.nibble[NTAG_W-1:0];
        expect_pos   <= here_pos;
        early_pend   <= 1'b0;
        anomaly      <= 1'b0;
      end else begin
        if (at_expect) begin
          found_cur    <= found_next || on_time;
          found_next   <= 1'b0;
          expect_valid <= 1'b1;
          expect_run   <= count_q.run;
          expect_tag   <= count_q.nibble[NTAG_W-1:0];
          expect_pos   <= here_pos;
        end else if (is_late) begin
          found_cur <= 1'b1;
        end else if (is_early) begin
          found_next <= 1'b1;
        end

        if (at_expect) early_pend <= 1'b0;
        if (is_early && (!early_pend || at_expect)) begin
          early_pend <= 1'b1;
          early_run  <= count_q.run;
          early_pos  <= here_pos;
        end

        if (is_early || is_late || flag_missing) anomaly <= 1'b1;
        else if (on_time) anomaly <= 1'b0;
      end
    end
  end

  // NEXT CROSSING
  logic               orbit_start;
  logic               boundary;
  logic               run_change;
  logic               run_start;
  logic               new_nibble;
  logic               first_cross;
  logic [BUNCH_W-1:0] bunch_next;
  logic               soft_reset_next;
  logic               restart_ahead;

  // Restart orbit by the flywheel count, for the adoption deferral
  assign restart_ahead = (plan_nibble_end && count_q.run) || (!first_cross &&
      cfg.ctrl.run_enable && (!count_q.run || nstart_pend || sreset_pend));
  assign defer = plan_orbit_last ? restart_ahead : (count_q.restart && count_q.run);

  assign bunch_next = adopt ? BUNCH_W'(offset_mod) : (plan_orbit_last ? '0 : plan_bunch_inc);
  assign orbit_start = (bunch_next == '0);
  assign boundary = orbit_start && plan_nibble_end && count_q.run;
  assign run_change = (cfg.ctrl.run_enable != count_q.run);
  assign act_now = orbit_start && !boundary && !first_cross &&
      (ecr_pend || nstart_pend || sreset_pend || run_change);
  assign run_start = act_now && run_change && cfg.ctrl.run_enable;
  // Outside a run there are no nibbles, and a run stop wins over a nibble start or soft reset.
  assign new_nibble = boundary || (act_now && (run_start ||
      (count_q.run && cfg.ctrl.run_enable && (nstart_pend || sreset_pend))));
  assign soft_reset_next = act_now && sreset_pend;

  always_comb begin
    count_d = count_q;
    if (cross_end && !first_cross) begin
      count_d.bunch = bunch_next;
      if (orbit_start) count_d.orbit = (act_now && ecr_pend) ? '0 : plan_orbit_inc;
      if (act_now) count_d.run = cfg.ctrl.run_enable;
      if (new_nibble) begin
        count_d.nibble          = plan_nibble_inc;
        count_d.orbit_in_nibble = '0;
        count_d.restart         = 1'b1;
        count_d.discard         = !boundary;
        count_d.nib_bad         = 1'b0;
      end else if (orbit_start) begin
        count_d.orbit_in_nibble = count_q.orbit_in_nibble + 1'b1;
        count_d.restart         = 1'b0;
        count_d.discard         = 1'b0;
      end
      if (flag_strobe || flag_jump) count_d.nib_bad = 1'b1;
    end else if (cross_end) begin
      count_d.restart = 1'b1;
      count_d.discard = 1'b1;
    end
  end

  // The first crossing after lock keeps the reset counts, so the first nibble is nibble 0.
  always_ff @(posedge clk) begin
    if (!rst_n) first_cross <= 1'b1;
    else if (cross_end) first_cross <= 1'b0;
  end

  // CONTEXT
  always_ff @(posedge clk) begin
    if (!rst_n) ctx.soft_reset <= 1'b0;
    else ctx.soft_reset <= cross_end && soft_reset_next;
  end

  assign ctx.phase       = phase;
  assign ctx.xing        = xing;
  assign ctx.ctx.bunch   = count_q.bunch;
  assign ctx.ctx.orbit   = count_q.orbit;
  assign ctx.ctx.tag     = count_q.nibble[NTAG_W-1:0];
  assign ctx.ctx.restart = count_q.restart;
  assign ctx.ctx.discard = count_q.discard;
  assign ctx.ctx.run     = count_q.run;
  assign ctx.ctx.nib_bad = count_q.nib_bad;

  assign stat.seq_idle   = !count_q.run;
  assign stat.seq_locked = locked;
  assign stat.seq_run    = count_q.run;

  // EVENT SLOTS
  typedef enum logic [2:0] {
    SLOT_OPEN    = 3'd0,
    SLOT_STROBE  = 3'd1,
    SLOT_JUMP    = 3'd2,
    SLOT_EARLY   = 3'd3,
    SLOT_LATE    = 3'd4,
    SLOT_MISSING = 3'd5,
    SLOT_EARLY_ADOPT = 3'd6
  } slot_e;

  localparam int NUM_EV_SLOTS = 7;

  logic       [NUM_EV_SLOTS-1:0] slot_valid;
  ulm_event_t                    slot_ev     [NUM_EV_SLOTS];
  logic       [NUM_EV_SLOTS-1:0] slot_push;
  ulm_event_t                    push_ev     [NUM_EV_SLOTS];
  logic       [NUM_EV_SLOTS-1:0] slot_pop;
  logic       [      NTAG_W-1:0] next_tag;
  logic       [    NIBBLE_W-1:0] next_nibble;
  logic       [     ORBIT_W-1:0] next_orbit;

  assign next_nibble = count_d.nibble;
  assign next_orbit  = count_d.orbit;
  assign next_tag    = count_d.nibble[NTAG_W-1:0];

  always_comb begin
    slot_push = '0;
    for (int i = 0; i < NUM_EV_SLOTS; i++) push_ev[i] = '0;

    // Strobe and jump flags carry the tag of the next crossing, BCR flags that of their expected
    // position.
    slot_push[SLOT_OPEN] = cross_end && !first_cross && new_nibble;
    push_ev[SLOT_OPEN] = '{EV_NIB_OPEN, next_tag, next_nibble, next_orbit};

    slot_push[SLOT_STROBE] = cross_end && !first_cross && flag_strobe;
    push_ev[SLOT_STROBE] = '{EV_STROBE, next_tag, '0, here_pos};

    slot_push[SLOT_JUMP] = cross_end && !first_cross && flag_jump;
    push_ev[SLOT_JUMP] = '{EV_BCR_JUMP, next_tag, '0, here_pos};

    slot_push[SLOT_EARLY] = cross_end && !first_cross && flag_early;
    push_ev[SLOT_EARLY] = '{EV_BCR_EARLY, count_q.nibble[NTAG_W-1:0], '0, early_pos};

    slot_push[SLOT_LATE] = cross_end && !first_cross && flag_late;
    push_ev[SLOT_LATE] = '{EV_BCR_LATE, expect_tag, '0, here_pos};

    slot_push[SLOT_MISSING] = cross_end && !first_cross && flag_missing;
    push_ev[SLOT_MISSING] = '{EV_BCR_MISSING, expect_tag, '0, expect_pos};

    slot_push[SLOT_EARLY_ADOPT] = cross_end && !first_cross && flag_early_adopt;
    push_ev[SLOT_EARLY_ADOPT] = '{EV_BCR_EARLY, count_q.nibble[NTAG_W-1:0], '0, here_pos};
  end

  always_comb begin
    slot_pop = '0;
    for (int i = 0; i < NUM_EV_SLOTS; i++) begin
      if (slot_valid[i] && slot_pop == '0) slot_pop[i] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      for (int i = 0; i < NUM_EV_SLOTS; i++) slot_ev[i] <= '0;
    end else begin
      for (int i = 0; i < NUM_EV_SLOTS; i++) begin
        if (slot_push[i]) begin
          slot_valid[i] <= 1'b1;
          slot_ev[i]    <= push_ev[i];
        end else if (slot_pop[i]) begin
          slot_valid[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
      err.ev    <= '0;
    end else begin
      err.valid <= slot_pop != '0;
      err.ev    <= '0;
      for (int i = 0; i < NUM_EV_SLOTS; i++) begin
        if (slot_pop[i]) err.ev <= slot_ev[i];
      end
    end
  end

endmodule
