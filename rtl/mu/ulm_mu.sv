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
          ulm_err_if.src     err,
          ulm_stat_if.mu     stat,
          ulm_rcv_if.unit    rcv
);

  localparam int INPUT_DEPTH = 16;  // readout words
  localparam int INPUT_LEVEL_W = $clog2(INPUT_DEPTH + 1);
  localparam int BUFFER_DEPTH = 6;  // unpacked values
  localparam int BUFFER_W = $clog2(BUFFER_DEPTH + 1);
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
  logic gains_ready;
  logic loading;
  logic gains_illegal;
  logic [NUM_GROUPS-1:0][GAIN_W-1:0] gains;
  logic [NUM_GROUPS-1:0] gain_parity;
  logic coef_event;
  ulm_event_t coef_event_data;
  // A disagreeing copy is repaired by the refresh and has no event code of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [5:0] copy_mismatch;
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
      claim_next.claim_pending = nibble_start;
      if (nibble_start) claim_next.slot_held = 1'b0;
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
  assign fill.claim     = claim_pending && !fault;
  assign fill.claim_tag = tag;

  // READOUT INPUT
  logic read_valid;
  ulm_hdata_t read_data;
  logic [BUNCH_W-1:0] read_bunch;
  logic [PORT_W-1:0] read_port;
  ulm_ecc_e read_ecc;
  logic [PORT_W-1:0] read_count;

  logic read_count_error;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) read_valid <= 1'b0;
    else read_valid <= rdo.valid && (state == S_RUN);
  end

  always_ff @(posedge clk) begin
    read_data  <= rdo.word;
    read_bunch <= rdo.bunch;
    read_port  <= rdo.port;
    read_ecc   <= rdo.ecc;
  end

  ulm_mu_parity_reg #(
      .WIDTH(PORT_W)
  ) u_read_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(restart || nibble_start),
      .d    (read_valid ? read_count + PORT_W'(1) : read_count),
      .q    (read_count),
      .error(read_count_error)
  );

  // PLAUSIBILITY
  logic [ZC_W-1:0] orbits;
  logic implausible;

  assign orbits = ZC_W'(1) << nsize;

  always_comb begin
    implausible = (read_ecc == ECC_UNCORR) || (read_ecc == ECC_POISON);
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      logic [ZC_W-1:0] hit_crossings;
      hit_crossings = orbits - read_data[j].zc;
      if (read_data[j].zc > orbits) implausible = 1'b1;
      if (read_data[j].hs < HS_W'(hit_crossings)) implausible = 1'b1;
      if (read_data[j].hs > (HS_W'(hit_crossings) << 4)) implausible = 1'b1;
    end
  end

  // CHECKED WORD
  logic word_valid;
  ulm_mu_word_t word_in;
  logic [BUNCH_W-1:0] word_bunch;
  logic [PORT_W-1:0] word_port;
  logic word_excluded;
  logic [NUM_PORTS-1:0] port_excluded;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) word_valid <= 1'b0;
    else word_valid <= read_valid;
  end

  always_ff @(posedge clk) begin
    word_in <= '{
        word: read_data,
        bunch: read_bunch,
        port: read_port,
        excluded: implausible,
        last: (read_count == PORT_W'(NUM_PORTS - 1))
    };
  end

  assign word_bunch = word_in.bunch;
  assign word_port = word_in.port;
  assign word_excluded = word_in.excluded;

  logic [NUM_PORTS-1:0] port_excluded_next;

  always_comb begin
    port_excluded_next = port_excluded;
    if (restart || nibble_start) port_excluded_next = '0;
    else if (word_valid && word_excluded) port_excluded_next[word_port] = 1'b1;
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

  // INPUT FIFO
  logic input_pop;
  logic input_empty;
  // Read only by the bound checker, which checks for overflow and records the worst occupancy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic input_full;
  logic [INPUT_LEVEL_W-1:0] input_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic input_error;
  ulm_mu_word_t head;

  ulm_mu_fifo #(
      .WIDTH($bits(ulm_mu_word_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (restart),
      .push     (word_valid),
      .push_data(word_in),
      .pop      (input_pop),
      .head     (head),
      .empty    (input_empty),
      .full     (input_full),
      .level    (input_level),
      .error    (input_error)
  );

  // UNPACK INTO LANES
  ulm_mu_value_t buffer[BUFFER_DEPTH];
  logic [BUFFER_W-1:0] buffered;
  logic [BUFFER_W-1:0] issued;
  logic [BUFFER_W-1:0] kept;
  ulm_mu_value_t head_values[GROUPS_PER_PORT];

  assign issued = (buffered > BUFFER_W'(LANES)) ? BUFFER_W'(LANES) : buffered;
  assign kept = buffered - issued;
  assign input_pop = !input_empty && gains_ready
      && (kept <= BUFFER_W'(BUFFER_DEPTH - GROUPS_PER_PORT));

  always_comb begin
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      head_values[j] = '{
          zc: head.word[j].zc,
          hs: head.word[j].hs,
          group: GROUP_W'({head.port, 2'(j)}),
          bunch: head.bunch,
          excluded: head.excluded,
          last: head.last && (j == GROUPS_PER_PORT - 1)
      };
    end
  end

  logic buffered_error;

  ulm_mu_parity_reg #(
      .WIDTH(BUFFER_W)
  ) u_buffered (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(restart),
      .d    (kept + (input_pop ? BUFFER_W'(GROUPS_PER_PORT) : '0)),
      .q    (buffered),
      .error(buffered_error)
  );

  // Kept values shift down by the number issued and the popped word lands behind them.
  // Every index below is a constant, so no read can pass the end of an array.
  always_ff @(posedge clk) begin
    for (int p = 0; p < BUFFER_DEPTH; p++) begin
      if (BUFFER_W'(p) < kept) begin
        for (int i = 1; i <= LANES; i++) begin
          if (p + i < BUFFER_DEPTH && issued == BUFFER_W'(i)) buffer[p] <= buffer[p+i];
        end
      end else if (input_pop) begin
        for (int j = 0; j < GROUPS_PER_PORT; j++) begin
          if (p >= j && kept == BUFFER_W'(p - j)) buffer[p] <= head_values[j];
        end
      end
    end
  end

  // LOG AND GAIN LANES
  // A soft reset or reinit also drops the values in flight, so none reaches the next readout.
  logic lane_rst_n;

  assign lane_rst_n = rst_n && !restart;

  ulm_mu_result_t result[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ulm_mu_lane u_lane (
        .clk        (clk),
        .rst_n      (lane_rst_n),
        .in_valid   (BUFFER_W'(l) < issued),
        .nsize      (nsize),
        .in_value   (buffer[l]),
        .gains      (gains),
        .gain_parity(gain_parity),
        .out_result (result[l])
    );
  end

  // BUNCH AVERAGE
  logic nibble_clear;
  logic bunch_valid;
  logic [BUNCH_W-1:0] bunch_number;
  logic [MU_W-1:0] bunch_raw;
  logic bunch_untrusted;
  logic sat_valid;
  logic [GROUP_W-1:0] sat_group;
  logic [BUNCH_W-1:0] sat_bunch;

  assign nibble_clear = nibble_start || restart;

  ulm_mu_bunch u_bunch (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (nibble_clear),
      .in_result    (result),
      .valid_groups (valid_groups),
      .out_valid    (bunch_valid),
      .out_bunch    (bunch_number),
      .out_raw      (bunch_raw),
      .out_untrusted(bunch_untrusted),
      .sat_valid    (sat_valid),
      .sat_group    (sat_group),
      .sat_bunch    (sat_bunch)
  );

  assign slot.req   = bunch_valid && slot_held && (state == S_RUN) && !fault;
  assign slot.we    = 1'b1;
  assign slot.slot  = slot_id;
  assign slot.addr  = bunch_number;
  assign slot.wdata = {16'h0, bunch_raw};
  assign slot.wflag = bunch_untrusted;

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

  ulm_mu_integ u_integ (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (nibble_clear),
      .check       (state != S_IDLE),
      .in_result   (result),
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

  assign front_busy = read_valid || word_valid || !input_empty || (buffered != '0);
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

  always_ff @(posedge clk) begin
    if (!rst_n || restart) fill.int_wr <= 1'b0;
    else fill.int_wr <= (state == S_WRITE) && slot_held && !stopped;
  end

  always_ff @(posedge clk) begin
    fill.int_idx <= int_index;
    if (int_poisoned) fill.int_data <= INT_POISON;
    else fill.int_data <= int_index[0] ? hit_integral[int_group] : mu_integral[int_group];
  end

  // HAND-OVER
  always_ff @(posedge clk) begin
    if (!rst_n || restart) fill.done <= 1'b0;
    else fill.done <= nibble_end && slot_held;
  end

  always_ff @(posedge clk) begin
    fill.done_slot <= slot_id;
    fill.done_mask <= valid_groups;
  end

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

  assign event_valid[0] = coef_event;
  assign event_data[0] = coef_event_data;
  assign event_valid[1] = word_valid && word_excluded;
  assign event_data[1] = '{code: EV_EXCLUDED, tag: tag, a: 32'({word_port, word_bunch}), b: '0};
  assign event_valid[2] = sat_valid;
  assign event_data[2] = '{code: EV_SATURATED, tag: tag, a: 32'({sat_group, sat_bunch}), b: '0};
  assign event_valid[3] = integral_event;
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
    illegal = control_error || read_count_error || buffered_error || drain_error
        || next_bunch_error || order_error || input_error || events_error || stray_illegal;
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
      .timeout  (timeout),
      .mismatch (copy_mismatch[5])
  );

  assign rcv.fault = fault;
  assign rcv.timeout = timeout;
  assign rcv.tag = tag;

  // STATUS
  assign stat.mu_idle = (state == S_IDLE) && !front_busy && (drain_count == '0) && events_empty
      && !stray_busy && !loading && !fault;

endmodule
