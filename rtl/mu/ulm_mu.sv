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
          ulm_stat_if.mu     stat
);

  localparam int INPUT_DEPTH = 16;  // readout words
  localparam int INPUT_LEVEL_W = $clog2(INPUT_DEPTH + 1);
  localparam int BUFFER_DEPTH = 6;  // unpacked values
  localparam int BUFFER_W = $clog2(BUFFER_DEPTH + 1);
  localparam int EVENT_DEPTH = 16;
  localparam int EVENT_SOURCES = 3;
  localparam int GAIN_INDEX_W = $clog2(GAIN_WORDS);
  localparam int INT_INDEX_W = 6;  // 2g: mu integral, 2g+1: hit integral
  // Cycles from the last value entering a lane to its slot write, with margin.
  localparam int DRAIN_CYCLES = 28;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_WRITE,
    S_FINISH
  } state_e;

  // SCHEDULE AND RUN START
  logic flush;
  logic run_seen;
  logic run_start;

  assign flush = ctx.soft_reset;
  assign run_start = ctx.xing && ctx.ctx.run && !run_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) run_seen <= 1'b0;
    else if (ctx.xing) run_seen <= ctx.ctx.run;
  end

  // NIBBLE STATE
  state_e state;
  logic nibble_start;
  logic readout_done;
  logic drained;
  logic [INT_INDEX_W-1:0] int_index;
  logic stray_busy;
  logic stray_start;

  assign nibble_start = rdo.start && (state == S_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state        <= S_IDLE;
      readout_done <= 1'b0;
      int_index    <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          readout_done <= 1'b0;
          int_index    <= '0;
          if (nibble_start) state <= S_RUN;
        end
        S_RUN: begin
          if (rdo.done) readout_done <= 1'b1;
          if (drained) state <= S_WRITE;
        end
        S_WRITE: begin
          int_index <= int_index + INT_INDEX_W'(1);
          if (int_index == INT_INDEX_W'(2 * NUM_GROUPS - 1)) state <= S_FINISH;
        end
        S_FINISH: if (!stray_busy) state <= S_IDLE;
        default:  state <= S_IDLE;
      endcase
    end
  end

  assign stray_start = (state == S_RUN) && drained;

  // NIBBLE CONTEXT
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag          <= '0;
      nsize        <= NSIZE_W'(NSIZE_MIN);
      port_flags   <= '0;
      nib_bad      <= 1'b0;
      valid_groups <= '0;
    end else if (nibble_start) begin
      tag <= rdo.tag;
      nsize <= cfg.cfg.nibble_size;
      port_flags <= rdo.port_flags;
      nib_bad <= rdo.nib_bad;
      valid_groups <= cfg.cfg.group_enable & ~stray_mask & ~flagged_groups
          & ~{NUM_GROUPS{rdo.nib_bad}};
    end
  end

  // SLOT CLAIM
  logic claim_pending;
  logic slot_held;
  logic [$clog2(NUM_REC_SLOTS)-1:0] slot_id;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      claim_pending <= 1'b0;
      slot_held     <= 1'b0;
      slot_id       <= '0;
    end else begin
      claim_pending <= nibble_start;
      if (nibble_start) slot_held <= 1'b0;
      else if (claim_pending) begin
        slot_held <= fill.avail;
        slot_id   <= fill.free_slot;
      end else if (fill.done) slot_held <= 1'b0;
    end
  end

  assign fill.claim     = claim_pending;
  assign fill.claim_tag = tag;

  // GAIN LOAD
  // Load the working copy after each restart orbit, once the previous readout is finished,
  // so that the next readout never waits on the store. A readout that finds no fresh copy
  // loads one first and holds its words in the input buffer meanwhile.
  logic restart_prev;
  logic load_pending;
  logic [NTAG_W-1:0] pending_tag;
  logic load_start;
  logic loading;
  logic load_abort;
  logic gains_ready;
  logic [NTAG_W-1:0] load_tag;
  logic [GAIN_INDEX_W-1:0] gain_index;
  logic [NUM_GROUPS-1:0][GAIN_W-1:0] gains;
  logic nibble_end;

  assign nibble_end = (state == S_FINISH) && !stray_busy;
  assign load_start = !loading && !flush
      && (nibble_start ? !gains_ready : (load_pending && state == S_IDLE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_prev <= 1'b0;
      load_pending <= 1'b0;
      pending_tag  <= '0;
    end else begin
      // only a run's restart orbit counts, since the store may hold no coefficients before
      if (ctx.xing) restart_prev <= ctx.ctx.restart && ctx.ctx.run;
      if (ctx.xing && restart_prev && ctx.ctx.run && !ctx.ctx.restart) begin
        load_pending <= 1'b1;
        pending_tag  <= ctx.ctx.tag;
      end else if (load_start && !nibble_start) begin
        load_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading     <= 1'b0;
      load_abort  <= 1'b0;
      gains_ready <= 1'b0;
      gain_index  <= '0;
      load_tag    <= '0;
    end else if (load_start) begin
      loading     <= 1'b1;
      load_abort  <= 1'b0;
      gains_ready <= 1'b0;
      gain_index  <= '0;
      load_tag    <= nibble_start ? rdo.tag : pending_tag;
    end else begin
      if (flush || nibble_end) gains_ready <= 1'b0;
      if (flush && loading) load_abort <= 1'b1;
      if (loading && coef.ack) begin
        gain_index <= gain_index + GAIN_INDEX_W'(1);
        if (load_abort || flush || gain_index == GAIN_INDEX_W'(GAIN_WORDS - 1)) begin
          loading     <= 1'b0;
          load_abort  <= 1'b0;
          gains_ready <= !(load_abort || flush);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (loading && coef.ack) begin
      gains[2*gain_index]   <= coef.rdata[GAIN_W-1:0];
      gains[2*gain_index+1] <= coef.rdata[2*GAIN_W-1:GAIN_W];
    end
  end

  assign coef.req  = loading;
  assign coef.addr = COEF_ADDR_W'(COEF_GAIN_BASE) + COEF_ADDR_W'(gain_index);

  // READOUT INPUT
  logic read_valid;
  ulm_hdata_t read_data;
  logic [BUNCH_W-1:0] read_bunch;
  logic [PORT_W-1:0] read_port;
  ulm_ecc_e read_ecc;
  logic [PORT_W-1:0] read_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) read_valid <= 1'b0;
    else read_valid <= rdo.valid && (state == S_RUN);
  end

  always_ff @(posedge clk) begin
    read_data  <= rdo.word;
    read_bunch <= rdo.bunch;
    read_port  <= rdo.port;
    read_ecc   <= rdo.ecc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || nibble_start) read_count <= '0;
    else if (read_valid) read_count <= read_count + PORT_W'(1);
  end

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
    if (!rst_n || flush) word_valid <= 1'b0;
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

  always_ff @(posedge clk) begin
    if (!rst_n || flush || nibble_start) port_excluded <= '0;
    else if (word_valid && word_excluded) port_excluded[word_port] <= 1'b1;
  end

  // INPUT FIFO
  logic input_pop;
  logic input_empty;
  // Read only by the bound checker, which checks for overflow and records the worst occupancy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic input_full;
  logic [INPUT_LEVEL_W-1:0] input_level;
  /* verilator lint_on UNUSEDSIGNAL */
  ulm_mu_word_t head;

  ulm_mu_fifo #(
      .WIDTH($bits(ulm_mu_word_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (word_valid),
      .push_data(word_in),
      .pop      (input_pop),
      .head     (head),
      .empty    (input_empty),
      .full     (input_full),
      .level    (input_level)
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

  always_ff @(posedge clk) begin
    if (!rst_n || flush) buffered <= '0;
    else buffered <= kept + (input_pop ? BUFFER_W'(GROUPS_PER_PORT) : '0);
  end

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
  ulm_mu_result_t result[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ulm_mu_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (BUFFER_W'(l) < issued),
        .nsize     (nsize),
        .in_value  (buffer[l]),
        .gains     (gains),
        .out_result(result[l])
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

  assign nibble_clear = nibble_start || flush;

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

  assign slot.req   = bunch_valid && slot_held && (state == S_RUN);
  assign slot.we    = 1'b1;
  assign slot.slot  = slot_id;
  assign slot.addr  = bunch_number;
  assign slot.wdata = {16'h0, bunch_raw};
  assign slot.wflag = bunch_untrusted;

  // GROUP INTEGRALS
  logic [NUM_GROUPS-1:0][INT_W-1:0] mu_integral;
  logic [NUM_GROUPS-1:0][INT_W-1:0] hit_integral;

  ulm_mu_integ u_integ (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (nibble_clear),
      .in_result   (result),
      .mu_integral (mu_integral),
      .hit_integral(hit_integral)
  );

  // DRAIN
  logic front_busy;
  logic [DRAIN_W-1:0] drain_count;

  assign front_busy = read_valid || word_valid || !input_empty || (buffered != '0);
  assign drained = readout_done && !front_busy && (drain_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || front_busy) drain_count <= DRAIN_W'(DRAIN_CYCLES);
    else if (drain_count != '0) drain_count <= drain_count - DRAIN_W'(1);
  end

  // INTEGRAL WRITES
  logic [GROUP_W-1:0] int_group;

  assign int_group = int_index[GROUP_W:1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) fill.int_wr <= 1'b0;
    else fill.int_wr <= (state == S_WRITE) && slot_held;
  end

  always_ff @(posedge clk) begin
    fill.int_idx  <= int_index;
    fill.int_data <= int_index[0] ? hit_integral[int_group] : mu_integral[int_group];
  end

  // HAND-OVER
  always_ff @(posedge clk) begin
    if (!rst_n || flush) fill.done <= 1'b0;
    else fill.done <= (state == S_FINISH) && !stray_busy && slot_held;
  end

  always_ff @(posedge clk) begin
    fill.done_slot <= slot_id;
    fill.done_mask <= valid_groups;
  end

  // STRAY MASKING
  logic [NUM_GROUPS-1:0] clean;
  logic stray_clear;
  // A disagreeing copy is repaired by the refresh and has no event code of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  logic stray_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      clean[g] = cfg.cfg.group_enable[g] && !port_flags[g/GROUPS_PER_PORT]
          && !port_excluded[g/GROUPS_PER_PORT] && !nib_bad;
    end
  end

  assign stray_clear = flush || run_start;

  ulm_mu_stray u_stray (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (stray_clear),
      .start      (stray_start),
      .clean      (clean),
      .mu_integral(mu_integral),
      .strikes    (cfg.cfg.stray_strikes),
      .fraction   (cfg.cfg.stray_frac),
      .min_clean  (cfg.cfg.stray_min_clean),
      .mask       (stray_mask),
      .busy       (stray_busy),
      .mismatch   (stray_mismatch)
  );

  // EVENTS
  logic [EVENT_SOURCES-1:0] event_valid;
  ulm_event_t event_data[EVENT_SOURCES];
  logic events_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_level;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign event_valid[0] = loading && coef.ack && coef.disagree;
  assign event_data[0]  = '{code: EV_COEF_LOAD, tag: load_tag, a: 32'(coef.addr), b: '0};
  assign event_valid[1] = word_valid && word_excluded;
  assign event_data[1]  = '{code: EV_EXCLUDED, tag: tag, a: 32'({word_port, word_bunch}), b: '0};
  assign event_valid[2] = sat_valid;
  assign event_data[2]  = '{code: EV_SATURATED, tag: tag, a: 32'({sat_group, sat_bunch}), b: '0};

  ulm_mu_events #(
      .SOURCES(EVENT_SOURCES),
      .DEPTH  (EVENT_DEPTH)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_valid(event_valid),
      .in_event(event_data),
      .empty   (events_empty),
      .level   (event_level),
      .err     (err)
  );

  // STATUS
  assign stat.mu_idle = (state == S_IDLE) && !front_busy && (drain_count == '0) && events_empty
      && !stray_busy && !loading;

endmodule
