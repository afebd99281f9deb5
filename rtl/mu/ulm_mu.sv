// Log pipelines, gains, bunch averages, group integrals and stray masking.
module ulm_mu
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          ulm_ctx_if.unit    ctx,
          ulm_cfg_if.unit    cfg,
          ulm_rdo_if.dst     rdo,
          ulm_coef_if.client coef,
          ulm_fill_if.mu     fill,
          ulm_slot_if.client slot,
          ulm_cls_if.mu      cls,
          ulm_err_if.src     err,
          ulm_stat_if.mu     stat,
          ulm_rcv_if.unit    rcv
);

  localparam int INPUT_DEPTH = 16;  // readout words
  localparam int INPUT_LEVEL_W = $clog2(INPUT_DEPTH + 1);
  localparam int COPIES = 2;  // front end and bunch path, each compared at its output
  localparam int EVENT_DEPTH = 16;
  localparam int EVENT_SOURCES = 5;
  localparam int INT_INDEX_W = 6;  // 2g: mu integral, 2g+1: hit integral
  localparam int SLOT_ID_W = $clog2(NUM_REC_SLOTS);
  // Cycles from the last value entering a lane to its slot write, with margin.
  localparam int DRAIN_CYCLES = 28;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int PROGRESS_MARGIN = 32;  // crossings beyond L from readout start to idle

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_WRITE,
    S_FINISH
  } state_e;

  // RECOVERY
  // A soft reset and a reinit both clear the working state. Only the soft reset clears the
  // stray mask, and only the reinit clears the fault.
  logic flush;
  logic reinit;
  logic restart;
  logic fault;
  logic illegal;
  logic overdue;
  logic stopped;  // no slot, fill or stray write in this cycle

  assign flush   = ctx.soft_reset;
  assign reinit  = rcv.reinit;
  assign restart = flush || reinit;
  assign stopped = fault || illegal || overdue;

  // RUN START AND GAIN COPY
  logic run_start;
  logic nibble_start;
  logic start_refused;  // readout start while faulted
  logic gains_ready;
  logic loading;
  logic gains_illegal;
  logic [NUM_GROUPS-1:0][GAIN_W-1:0] gains;
  logic [NUM_GROUPS-1:0] gain_parity;
  logic coef_event;
  ulm_event_t coef_event_data;
  // A disagreeing copy is repaired by the refresh and has no event code of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [6:0] copy_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // NIBBLE STATE
  typedef struct packed {
    state_e state;
    logic readout_done;
    logic [INT_INDEX_W-1:0] int_index;
  } control_t;

  control_t control;
  control_t control_next;
  logic control_error;
  state_e state;
  logic readout_done;
  logic [INT_INDEX_W-1:0] int_index;
  logic nibble_end;
  logic drained;
  logic stray_busy;
  logic stray_ready;
  logic stray_start;

  assign nibble_start = rdo.start && (state == S_IDLE) && !fault;
  assign start_refused = rdo.start && fault;
  assign nibble_end   = (state == S_FINISH) && stray_ready && !stopped;

  // A faulted unit holds its state until the reinit.
  always_comb begin
    control_next = control;
    if (!fault) begin
      case (state)
        S_IDLE: begin
          control_next.readout_done = 1'b0;
          control_next.int_index = '0;
          if (nibble_start) control_next.state = S_RUN;
        end
        S_RUN: begin
          if (rdo.done) control_next.readout_done = 1'b1;
          if (drained) control_next.state = S_WRITE;
        end
        S_WRITE: begin
          control_next.int_index = int_index + INT_INDEX_W'(1);
          if (int_index == INT_INDEX_W'(2 * NUM_GROUPS - 1)) control_next.state = S_FINISH;
        end
        S_FINISH: begin
          if (nibble_end) begin
            control_next.state = S_IDLE;
            control_next.readout_done = 1'b0;
          end
        end
        default: control_next.state = S_IDLE;
      endcase
    end
  end

  ulm_mu_parity_reg #(
      .WIDTH($bits(control_t)),
      .RESET({S_IDLE, 1'b0, INT_INDEX_W'(0)})
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(restart),
      .d    (control_next),
      .q    (control),
      .error(control_error)
  );

  assign state = control.state;
  assign readout_done = control.readout_done;
  assign int_index = control.int_index;
  assign stray_start = (state == S_RUN) && drained && !fault;

  // GAINS
  ulm_mu_gains u_gains (
      .clk         (clk),
      .rst_n       (rst_n),
      .xing        (ctx.xing),
      .run         (ctx.ctx.run),
      .restart     (ctx.ctx.restart),
      .tag         (ctx.ctx.tag),
      .flush       (flush),
      .nibble_start(nibble_start),
      .start_tag   (rdo.tag),
      .nibble_end  (nibble_end),
      .unit_free   ((state == S_IDLE) || fault),
      .run_start   (run_start),
      .gains_ready (gains_ready),
      .loading     (loading),
      .gains       (gains),
      .gain_parity (gain_parity),
      .event_valid (coef_event),
      .event_data  (coef_event_data),
      .illegal     (gains_illegal),
      .mismatch    (copy_mismatch[0]),
      .coef        (coef)
  );

  // NIBBLE CONTEXT
  typedef struct packed {
    logic [NTAG_W-1:0] tag;
    logic [NSIZE_W-1:0] nsize;
    logic [NUM_PORTS-1:0] port_flags;
    logic nib_bad;
    logic [NUM_GROUPS-1:0] valid_groups;
  } context_t;

  localparam context_t CONTEXT_RESET = '{
      tag: '0,
      nsize: NSIZE_W'(NSIZE_MIN),
      port_flags: '0,
      nib_bad: 1'b0,
      valid_groups: '0
  };

  context_t nibble;
  context_t nibble_next;
  logic [NTAG_W-1:0] tag;
  logic [NSIZE_W-1:0] nsize;
  logic [NUM_PORTS-1:0] port_flags;
  logic nib_bad;
  logic [NUM_GROUPS-1:0] valid_groups;
  logic [NUM_GROUPS-1:0] stray_mask;
  logic [NUM_GROUPS-1:0] flagged_groups;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) flagged_groups[g] = rdo.port_flags[g/GROUPS_PER_PORT];
  end

  always_comb begin
    nibble_next = nibble;
    // A refused start still claims a slot, under its own tag
    if (start_refused) nibble_next.tag = rdo.tag;
    if (nibble_start) begin
      nibble_next.tag = rdo.tag;
      nibble_next.nsize = cfg.cfg.nibble_size;
      nibble_next.port_flags = rdo.port_flags;
      nibble_next.nib_bad = rdo.nib_bad;
      nibble_next.valid_groups = cfg.cfg.group_enable & ~stray_mask & ~flagged_groups
          & ~{NUM_GROUPS{rdo.nib_bad}};
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(context_t)),
      .RESET(CONTEXT_RESET)
  ) u_context (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (nibble_next),
      .q       (nibble),
      .mismatch(copy_mismatch[1])
  );

  assign tag = nibble.tag;
  assign nsize = nibble.nsize;
  assign port_flags = nibble.port_flags;
  assign nib_bad = nibble.nib_bad;
  assign valid_groups = nibble.valid_groups;

  // TEMPLATE SELECTION
  // Taken at the readout start, so a register write during a readout acts from the next one.
  logic [NUM_GROUPS-1:0][TPL_W-1:0] template_sel;

  ulm_tmr_reg #(
      .WIDTH(NUM_GROUPS * TPL_W)
  ) u_selection (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (nibble_start),
      .wdata   (cfg.cfg.template_sel),
      .q       (template_sel),
      .mismatch(copy_mismatch[6])
  );

  // SLOT CLAIM
  typedef struct packed {
    logic claim_pending;
    logic slot_held;
    logic [SLOT_ID_W-1:0] slot_id;
  } claim_t;

  claim_t claim;
  claim_t claim_next;
  logic claim_pending;
  logic slot_held;
  logic [SLOT_ID_W-1:0] slot_id;

  always_comb begin
    claim_next = claim;
    if (restart) claim_next = '0;
    else begin
      claim_next.claim_pending = nibble_start || start_refused;
      if (nibble_start || start_refused) claim_next.slot_held = 1'b0;
      else if (claim_pending) begin
        claim_next.slot_held = fill.avail && !fault;
        claim_next.slot_id   = fill.free_slot;
      end else if (fill.done) claim_next.slot_held = 1'b0;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(claim_t))
  ) u_claim (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (claim_next),
      .q       (claim),
      .mismatch(copy_mismatch[2])
  );

  assign claim_pending  = claim.claim_pending;
  assign slot_held      = claim.slot_held;
  assign slot_id        = claim.slot_id;
  // A claim pending when the unit faults still goes out, and so does the claim of a readout that
  // starts while the unit is faulted. The formatter then counts the nibble in the skip count, either
  // as a failed claim or when the reinit frees the slot.
  assign fill.claim     = claim_pending;
  assign fill.claim_tag = tag;

  // The class values of a nibble start where the formatter takes its claim.
  assign cls.start = claim_pending && fill.avail && !restart && !stopped;
  assign cls.tag   = tag;

  // FRONT END IN TWO COPIES
  // Both copies take the same readout words and must give the same lane results. Copy 0 feeds the
  // bunch averages and the integrals, and copy 1 is only compared with it.
  logic [COPIES-1:0] copy_word_valid;
  logic [BUNCH_W-1:0] copy_word_bunch[COPIES];
  logic [PORT_W-1:0] copy_word_port[COPIES];
  logic [COPIES-1:0] copy_word_excluded;
  // The FIFO status of copy 1 is not read, because an overflow there shows as a lane mismatch.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COPIES-1:0] copy_pop;
  logic [COPIES-1:0] copy_full;
  logic [INPUT_LEVEL_W-1:0] copy_level[COPIES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COPIES-1:0] copy_busy;
  logic [COPIES-1:0] copy_error;
  ulm_mu_result_t copy_result[COPIES][LANES];

  for (genvar c = 0; c < COPIES; c++) begin : g_front
    ulm_mu_front #(
        .INPUT_DEPTH(INPUT_DEPTH)
    ) u_front (
        .clk          (clk),
        .rst_n        (rst_n),
        .restart      (restart),
        .nibble_start (nibble_start),
        .running      (state == S_RUN),
        .gains_ready  (gains_ready),
        .nsize        (nsize),
        .rdo_valid    (rdo.valid),
        .rdo_word     (rdo.word),
        .rdo_bunch    (rdo.bunch),
        .rdo_port     (rdo.port),
        .rdo_ecc      (rdo.ecc),
        .gains        (gains),
        .gain_parity  (gain_parity),
        .word_valid   (copy_word_valid[c]),
        .word_bunch   (copy_word_bunch[c]),
        .word_port    (copy_word_port[c]),
        .word_excluded(copy_word_excluded[c]),
        .input_pop    (copy_pop[c]),
        .input_full   (copy_full[c]),
        .input_level  (copy_level[c]),
        .busy         (copy_busy[c]),
        .error        (copy_error[c]),
        .result       (copy_result[c])
    );
  end

  // Read only by the bound checker, which checks for overflow and records the worst occupancy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic word_valid;
  logic input_pop;
  logic input_full;
  logic [INPUT_LEVEL_W-1:0] input_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_valid  = copy_word_valid[0];
  assign input_pop   = copy_pop[0];
  assign input_full  = copy_full[0];
  assign input_level = copy_level[0];

  // EXCLUDED WORDS
  // A word excluded by either copy raises the event and marks its port, so that a flipped bit can
  // add an exclusion but never hide one.
  logic [COPIES-1:0] copy_excludes;
  logic excluded_valid;
  logic [BUNCH_W-1:0] excluded_bunch;
  logic [PORT_W-1:0] excluded_port;
  logic [NUM_PORTS-1:0] port_excluded;
  logic [NUM_PORTS-1:0] port_excluded_next;

  assign copy_excludes  = copy_word_valid & copy_word_excluded;
  assign excluded_valid = copy_excludes != '0;
  assign excluded_bunch = copy_excludes[0] ? copy_word_bunch[0] : copy_word_bunch[1];
  assign excluded_port  = copy_excludes[0] ? copy_word_port[0] : copy_word_port[1];

  always_comb begin
    port_excluded_next = port_excluded;
    if (restart || nibble_start) port_excluded_next = '0;
    else begin
      for (int c = 0; c < COPIES; c++) begin
        if (copy_excludes[c]) port_excluded_next[copy_word_port[c]] = 1'b1;
      end
    end
  end

  ulm_tmr_reg #(
      .WIDTH(NUM_PORTS)
  ) u_port_excluded (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (port_excluded_next),
      .q       (port_excluded),
      .mismatch(copy_mismatch[3])
  );

  // LANE COMPARE
  // A lane whose copies disagree marks its bunch untrusted and poisons the group that either copy
  // names. Idle stages are not compared, because a flip there carries no value.
  ulm_mu_result_t result[LANES];
  logic [LANES-1:0] lane_mismatch;
  logic [NUM_GROUPS-1:0] lane_groups_bad;

  always_comb begin
    lane_groups_bad = '0;
    for (int l = 0; l < LANES; l++) begin
      result[l] = copy_result[0][l];
      lane_mismatch[l] = (copy_result[0][l].valid != copy_result[1][l].valid)
          || (copy_result[0][l].valid && (copy_result[0][l] != copy_result[1][l]));
      for (int c = 0; c < COPIES; c++) begin
        if (lane_mismatch[l] && copy_result[c][l].valid) begin
          lane_groups_bad[copy_result[c][l].side.group] = 1'b1;
        end
      end
    end
  end

  // BUNCH AVERAGE IN TWO COPIES
  logic nibble_clear;
  logic [COPIES-1:0] copy_bunch_valid;
  logic [BUNCH_W-1:0] copy_bunch_number[COPIES];
  logic [MU_W-1:0] copy_bunch_raw[COPIES];
  logic [COPIES-1:0] copy_bunch_untrusted;
  ulm_cls_t copy_bunch_class[COPIES];
  logic [COPIES-1:0] copy_sat_valid;
  logic [GROUP_W-1:0] copy_sat_group[COPIES];
  logic [BUNCH_W-1:0] copy_sat_bunch[COPIES];

  assign nibble_clear = nibble_start || restart;

  for (genvar c = 0; c < COPIES; c++) begin : g_bunch
    ulm_mu_bunch u_bunch (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (nibble_clear),
        .in_result    (result),
        .in_suspect   (lane_mismatch),
        .valid_groups (valid_groups),
        .template_sel (template_sel),
        .out_valid    (copy_bunch_valid[c]),
        .out_bunch    (copy_bunch_number[c]),
        .out_raw      (copy_bunch_raw[c]),
        .out_untrusted(copy_bunch_untrusted[c]),
        .out_class    (copy_bunch_class[c]),
        .sat_valid    (copy_sat_valid[c]),
        .sat_group    (copy_sat_group[c]),
        .sat_bunch    (copy_sat_bunch[c])
    );
  end

  // BUNCH COMPARE
  // A bunch whose copies disagree on its number, raw value, class values or flag is written
  // untrusted. Copies that disagree on a close fault the unit, as a lost or extra close would.
  logic bunch_valid;
  logic [BUNCH_W-1:0] bunch_number;
  logic bunch_mismatch;
  logic close_mismatch;
  logic sat_valid;
  logic [GROUP_W-1:0] sat_group;
  logic [BUNCH_W-1:0] sat_bunch;

  assign bunch_valid = copy_bunch_valid[0];
  assign bunch_number = copy_bunch_number[0];
  assign close_mismatch = copy_bunch_valid[0] != copy_bunch_valid[1];
  assign bunch_mismatch = (copy_bunch_number[0] != copy_bunch_number[1])
      || (copy_bunch_raw[0] != copy_bunch_raw[1])
      || (copy_bunch_untrusted[0] != copy_bunch_untrusted[1])
      || (copy_bunch_class[0] != copy_bunch_class[1]);

  // either copy raises the saturation event
  assign sat_valid = copy_sat_valid != '0;
  assign sat_group = copy_sat_valid[0] ? copy_sat_group[0] : copy_sat_group[1];
  assign sat_bunch = copy_sat_valid[0] ? copy_sat_bunch[0] : copy_sat_bunch[1];

  assign slot.req   = bunch_valid && slot_held && (state == S_RUN) && !fault;
  assign slot.we    = 1'b1;
  assign slot.slot  = slot_id;
  assign slot.addr  = bunch_number;
  assign slot.wdata = {16'h0, copy_bunch_raw[0]};
  assign slot.wflag = copy_bunch_untrusted[0] || bunch_mismatch;

  assign cls.we    = slot.req && !stopped;
  assign cls.bunch = bunch_number;
  assign cls.data  = copy_bunch_class[0];

  // BUNCH ORDER
  // Bunches close in order 0 to L-1, so a lost or extra close is found at once.
  logic [LEN_W-1:0] next_bunch;
  logic next_bunch_error;
  logic order_error;

  ulm_mu_parity_reg #(
      .WIDTH(LEN_W)
  ) u_next_bunch (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(restart || nibble_start),
      .d    ((bunch_valid && state == S_RUN) ? next_bunch + LEN_W'(1) : next_bunch),
      .q    (next_bunch),
      .error(next_bunch_error)
  );

  assign order_error = (bunch_valid && state == S_RUN
      && (LEN_W'(bunch_number) != next_bunch || next_bunch >= cfg.cfg.orbit_len))
      || (stray_start && next_bunch != cfg.cfg.orbit_len);

  // GROUP INTEGRALS
  logic [NUM_GROUPS-1:0][INT_W-1:0] mu_integral;
  logic [NUM_GROUPS-1:0][INT_W-1:0] hit_integral;
  logic [NUM_GROUPS-1:0] mu_poison;
  logic [NUM_GROUPS-1:0] hit_poison;
  logic integral_event;
  ulm_mu_parity_field_e integral_field;
  logic [GROUP_W-1:0] integral_group;
  logic [BUNCH_W-1:0] integral_bunch;

  // The check enable is registered from the next state, once for every group, because the decoded
  // state drove every integral check and missed the clock. It equals state != S_IDLE in every cycle.
  logic [NUM_GROUPS-1:0] integral_check_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) integral_check_q <= '0;
    else integral_check_q <= {NUM_GROUPS{control_next.state != S_IDLE}};
  end

  ulm_mu_integ u_integ (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (nibble_clear),
      .check       (integral_check_q),
      .in_result   (result),
      .lane_bad    (lane_groups_bad),
      .mu_integral (mu_integral),
      .hit_integral(hit_integral),
      .mu_poison   (mu_poison),
      .hit_poison  (hit_poison),
      .event_valid (integral_event),
      .event_field (integral_field),
      .event_group (integral_group),
      .event_bunch (integral_bunch)
  );

  // DRAIN
  logic front_busy;
  logic [DRAIN_W-1:0] drain_count;

  assign front_busy = copy_busy != '0;
  assign drained = readout_done && !front_busy && (drain_count == '0);

  logic drain_error;

  ulm_mu_parity_reg #(
      .WIDTH(DRAIN_W),
      .RESET(DRAIN_W'(DRAIN_CYCLES))
  ) u_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(restart || front_busy),
      .d    ((drain_count != '0) ? drain_count - DRAIN_W'(1) : drain_count),
      .q    (drain_count),
      .error(drain_error)
  );

  // INTEGRAL WRITES
  logic [GROUP_W-1:0] int_group;

  assign int_group = int_index[GROUP_W:1];

  logic int_poisoned;

  assign int_poisoned = int_index[0] ? hit_poison[int_group] : mu_poison[int_group];

  logic int_write;
  logic [INT_W-1:0] int_value;

  assign int_write = (state == S_WRITE) && slot_held && !stopped;
  assign int_value = int_poisoned ? INT_POISON
      : (int_index[0] ? hit_integral[int_group] : mu_integral[int_group]);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) fill.int_wr <= 1'b0;
    else fill.int_wr <= int_write;
  end

  always_ff @(posedge clk) begin
    fill.int_idx  <= int_index;
    fill.int_data <= int_value;
  end

  // INTEGRAL OUTPUT CHECK
  // A second register takes the same write, in an instance of its own so that synthesis keeps it.
  // A disagreement faults the unit, which drops the nibble and counts it in the skip count.
  typedef struct packed {
    logic write;
    logic [INT_INDEX_W-1:0] index;
    logic [INT_W-1:0] value;
  } int_out_t;

  int_out_t int_out;
  int_out_t int_check;
  logic output_mismatch;

  assign int_out = '{write: int_write, index: int_index, value: int_value};

  ulm_mu_check_reg #(
      .WIDTH($bits(int_out_t))
  ) u_int_check (
      .clk  (clk),
      .rst_n(rst_n && !restart),
      .d    (int_out),
      .q    (int_check)
  );

  assign output_mismatch = (fill.int_wr != int_check.write)
      || (int_check.write && ((fill.int_idx != int_check.index) || (fill.int_data != int_check.value)));

  // HAND-OVER
  // The formatter keeps no check bit for the hand-over, so its register is triplicated.
  typedef struct packed {
    logic done;
    logic [SLOT_ID_W-1:0] slot;
    logic [NUM_GROUPS-1:0] mask;
  } handover_t;

  handover_t handover;
  handover_t handover_next;

  assign handover_next = '{done: nibble_end && slot_held && !restart, slot: slot_id, mask: valid_groups};

  ulm_tmr_reg #(
      .WIDTH($bits(handover_t))
  ) u_handover (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (handover_next),
      .q       (handover),
      .mismatch(copy_mismatch[5])
  );

  assign fill.done      = handover.done;
  assign fill.done_slot = handover.slot;
  assign fill.done_mask = handover.mask;

  // STRAY MASKING
  logic [NUM_GROUPS-1:0] clean;
  logic stray_clear;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      clean[g] = cfg.cfg.group_enable[g] && !port_flags[g/GROUPS_PER_PORT]
          && !port_excluded[g/GROUPS_PER_PORT] && !nib_bad && !mu_poison[g] && !hit_poison[g];
    end
  end

  assign stray_clear = flush || run_start;

  logic stray_illegal;
  logic stray_parity_event;

  ulm_mu_stray u_stray (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (stray_clear),
      .reinit      (reinit),
      .start       (stray_start),
      .commit      (nibble_end),
      .clean       (clean),
      .mu_integral (mu_integral),
      .poisoned    (mu_poison | hit_poison),
      .strikes     (cfg.cfg.stray_strikes),
      .fraction    (cfg.cfg.stray_frac),
      .min_clean   (cfg.cfg.stray_min_clean),
      .mask        (stray_mask),
      .busy        (stray_busy),
      .ready       (stray_ready),
      .illegal     (stray_illegal),
      .parity_event(stray_parity_event),
      .mismatch    (copy_mismatch[4])
  );

  // EVENTS
  logic [EVENT_SOURCES-1:0] event_valid;
  ulm_event_t event_data[EVENT_SOURCES];
  logic events_empty;
  logic events_error;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_level;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the gain loader raises events while the unit is idle. A flipped source register of an
  // idle unit would charge its event to the last nibble, whose map may already be closed. The
  // integral check of the last cycle before idle is still sent.
  logic events_open;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) events_open <= 1'b0;
    else events_open <= (state != S_IDLE);
  end

  logic reading;

  assign reading = (state != S_IDLE) || events_open;

  assign event_valid[0] = coef_event;
  assign event_data[0] = coef_event_data;
  assign event_valid[1] = excluded_valid && reading;
  assign event_data[1] = '{code: EV_EXCLUDED, tag: tag, a: 32'({excluded_port, excluded_bunch}), b: '0};
  assign event_valid[2] = sat_valid && reading;
  assign event_data[2] = '{code: EV_SATURATED, tag: tag, a: 32'({sat_group, sat_bunch}), b: '0};
  assign event_valid[3] = integral_event && reading;
  assign event_data[3] = '{
          code: EV_PARITY,
          tag: tag,
          a: {UNIT_MU, integral_field, 24'(integral_group)},
          b: 32'(integral_bunch)
      };
  assign event_valid[4] = stray_parity_event;
  assign event_data[4] = '{
          code: EV_PARITY,
          tag: tag,
          a: {UNIT_MU, PARITY_STRAY, 24'(0)},
          b: '0
      };

  ulm_mu_events #(
      .SOURCES(EVENT_SOURCES),
      .DEPTH  (EVENT_DEPTH)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (restart),
      .in_valid(event_valid),
      .in_event(event_data),
      .empty   (events_empty),
      .level   (event_level),
      .error   (events_error),
      .err     (err)
  );

  // ILLEGAL STATES
  // Besides the parity failures, these combinations cannot occur: the stray update runs only
  // while the integrals are written, the integral index moves only in S_WRITE, and a claim is
  // answered before a slot is held.
  always_comb begin
    illegal = control_error || (copy_error != '0) || drain_error || next_bunch_error || order_error
        || close_mismatch || output_mismatch || events_error || stray_illegal;
    if (state == S_IDLE && readout_done) illegal = 1'b1;
    if ((state == S_WRITE || state == S_FINISH) && !readout_done) illegal = 1'b1;
    if (state != S_WRITE && int_index != '0) illegal = 1'b1;
    if (stray_busy && (state == S_IDLE || state == S_RUN)) illegal = 1'b1;
    if (claim_pending && slot_held) illegal = 1'b1;
    if (gains_illegal) illegal = 1'b1;
  end

  // FAULT AND PROGRESS
  logic timeout;

  ulm_mu_guard #(
      .MARGIN(PROGRESS_MARGIN)
  ) u_guard (
      .clk      (clk),
      .rst_n    (rst_n),
      .xing     (ctx.xing),
      .orbit_len(cfg.cfg.orbit_len),
      .busy     ((state != S_IDLE) || loading),
      .illegal  (illegal),
      .reinit   (reinit),
      .overdue  (overdue),
      .fault    (fault),
      .timeout  (timeout)
  );

  assign rcv.fault = fault;
  assign rcv.timeout = timeout;
  assign rcv.tag = tag;

  // STATUS
  assign stat.mu_idle = (state == S_IDLE) && !front_busy && (drain_count == '0) && events_empty
      && !stray_busy && !loading && !fault;

endmodule
