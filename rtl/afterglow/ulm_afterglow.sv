// Afterglow recursion over the orbit, with the pedestal of the empty bunches.
module ulm_afterglow
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_job_if.ag job,
    ulm_coef_if.client coef,
    ulm_slot_if.client slot,
    ulm_err_if.src err,
    ulm_stat_if.ag stat
);

  localparam int NUM_LANES = 4;
  localparam int RING_W = $clog2(K_MAX / NUM_LANES);
  localparam int STEP_MIN = 8;  // recursion latency, from the k = 1 issue to y in the window
  localparam int H_COUNT_W = $clog2(H_WORDS + 1);
  localparam int FILL_W = $clog2(FILL_WORDS + 1);
  localparam int BIT_W = $clog2(REG_DATA_W);
  localparam int SUM_W = MUC_W + BUNCH_W + 1;
  localparam int COUNT_W = BUNCH_W + 1;
  localparam int SLOT_SEL_W = $clog2(NUM_REC_SLOTS);
  localparam logic signed [Y_W:0] MUC_MAX = (Y_W + 1)'((1 <<< (MUC_W - 1)) - 1);
  localparam logic signed [Y_W:0] MUC_MIN = -(Y_W + 1)'(1 <<< (MUC_W - 1));

  typedef enum logic [2:0] {
    AG_IDLE,
    AG_LOAD,
    AG_RUN,
    AG_DRAIN,
    AG_DIVIDE
  } ag_state_e;

  ag_state_e state_q;

  // job settings
  logic [SLOT_SEL_W-1:0] slot_q;
  logic [NTAG_W-1:0] tag_q;
  logic [K_W-1:0] k_q;
  logic [LEN_W-1:0] len_q;
  logic [RING_W-1:0] ring_last_q;  // step length minus one
  logic [H_COUNT_W-1:0] h_words_q;
  logic [FILL_W-1:0] fill_words_q;
  logic [K_W-1:0] k_start;
  logic [K_W-1:0] k_groups;

  // step sequencing
  logic [RING_W-1:0] cycle_q;
  logic [BUNCH_W-1:0] bunch_q;
  logic [LEN_W-1:0] pass_base_q;  // first step of the pass
  logic [LEN_W-1:0] pass_next;
  logic last_pass_q;
  logic issue;
  logic issue_first;
  logic issue_last;
  logic step_end;
  logic orbit_end;

  // slot access
  logic [SLOT_RD_LAT-1:0] read_track_q;
  logic read_return;
  logic [MU_W-1:0] x_hold_q;
  logic x_dbe_q;
  logic slot_req_q;
  logic slot_we_q;
  logic [BUNCH_W-1:0] slot_addr_q;
  logic [SLOT_DATA_W-1:0] slot_wdata_q;
  logic slot_wflag_q;

  // result of the previous step
  logic result_pending_q;
  logic result_last_q;
  logic result_dbe_q;
  logic [BUNCH_W-1:0] result_bunch_q;
  logic [MU_W-1:0] result_x_q;
  logic signed [Y_W-1:0] y;
  logic y_valid;
  logic signed [Y_W:0] y_round;
  logic signed [Y_W:0] y_half;
  logic [MUC_W-1:0] muc;
  logic result_write;

  // coefficient and filling-mask fetch
  logic coef_req_q;
  logic [COEF_ADDR_W-1:0] coef_addr_q;
  logic coef_fill_q;
  logic coef_live_q;
  logic [H_COUNT_W-1:0] h_next_q;
  logic [FILL_W-1:0] fill_next_word_q;
  logic [REG_DATA_W-1:0] fill_cur_q;
  logic [REG_DATA_W-1:0] fill_next_q;
  logic fill_cur_valid_q;
  logic fill_next_valid_q;
  logic want_h;
  logic want_fill;
  logic h_ack;
  logic fill_ack;
  logic fill_consume;
  logic h_loaded;
  logic [H_COUNT_W-2:0] h_word;
  logic [RING_W-1:0] h_pos;
  logic [H_W-1:0] h_high;

  // pedestal
  logic pedestal_add_q;
  logic [MUC_W-1:0] pedestal_value_q;
  logic signed [SUM_W-1:0] pedestal_sum_q;
  logic [COUNT_W-1:0] pedestal_count_q;
  logic divider_start;
  logic divider_done;
  logic [MUC_W-1:0] divider_quotient;

  // events
  logic slot_event;
  ulm_event_t slot_event_data;
  logic coef_event;
  logic coef_hold_q;
  logic [COEF_ADDR_W-1:0] coef_hold_addr_q;
  logic err_valid_q;
  ulm_event_t err_ev_q;

  // JOB SETTINGS
  assign k_start  = (cfg.cfg.afterglow_k > K_W'(K_MAX)) ? K_W'(K_MAX) : cfg.cfg.afterglow_k;
  assign k_groups = (k_start + K_W'(NUM_LANES - 1)) >> $clog2(NUM_LANES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
      tag_q <= '0;
      k_q <= '0;
      len_q <= '0;
      ring_last_q <= RING_W'(STEP_MIN - 1);
      h_words_q <= '0;
      fill_words_q <= '0;
    end else if (state_q == AG_IDLE && job.start) begin
      slot_q <= job.slot;
      tag_q <= job.tag;
      k_q <= k_start;
      len_q <= cfg.cfg.orbit_len;
      ring_last_q <= RING_W'((k_groups > K_W'(STEP_MIN)) ? k_groups - 1'b1 : K_W'(STEP_MIN - 1));
      h_words_q <= H_COUNT_W'((k_start + 1'b1) >> 1);
      fill_words_q <= FILL_W'((cfg.cfg.orbit_len + LEN_W'(REG_DATA_W - 1)) >> BIT_W);
    end
  end

  // STATE
  assign h_loaded = h_next_q == h_words_q;
  assign orbit_end = bunch_q == BUNCH_W'(len_q - 1'b1);
  assign divider_start = state_q == AG_DRAIN && !result_pending_q && !pedestal_add_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ctx.soft_reset) begin
      state_q <= AG_IDLE;
    end else begin
      case (state_q)
        AG_IDLE: begin
          if (job.start) begin
            state_q <= AG_LOAD;
          end
        end
        AG_LOAD: begin
          if (h_loaded && fill_cur_valid_q) begin
            state_q <= AG_RUN;
          end
        end
        AG_RUN: begin
          if (step_end && orbit_end && last_pass_q) begin
            state_q <= AG_DRAIN;
          end
        end
        AG_DRAIN: begin
          if (divider_start) begin
            state_q <= AG_DIVIDE;
          end
        end
        AG_DIVIDE: begin
          if (divider_done) begin
            state_q <= AG_IDLE;
          end
        end
        default: state_q <= AG_IDLE;
      endcase
    end
  end

  // STEP SEQUENCING
  assign issue = state_q == AG_RUN;
  assign issue_first = cycle_q == '0;
  assign issue_last = cycle_q == ring_last_q;
  assign step_end = issue && issue_last;
  assign pass_next = pass_base_q + len_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ctx.soft_reset) begin
      cycle_q <= '0;
      bunch_q <= '0;
      pass_base_q <= '0;
      last_pass_q <= 1'b0;
    end else if (state_q == AG_IDLE) begin
      cycle_q <= '0;
      bunch_q <= '0;
      pass_base_q <= '0;
      last_pass_q <= k_start == '0;
    end else if (issue) begin
      cycle_q <= issue_last ? '0 : cycle_q + 1'b1;
      if (issue_last) begin
        bunch_q <= orbit_end ? '0 : bunch_q + 1'b1;
        if (orbit_end) begin
          pass_base_q <= pass_next;
          last_pass_q <= pass_next >= LEN_W'(k_q);
        end
      end
    end
  end

  // SLOT ACCESS
  // Reads go out in the second cycle of a step and return in the fifth. The
  // write of a result comes in the ninth cycle, which wraps to the first
  // cycle of the next step when a step is eight cycles long.
  assign read_return  = read_track_q[SLOT_RD_LAT-1] && slot.rvalid;
  assign result_write = y_valid && result_pending_q && result_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ctx.soft_reset) begin
      read_track_q <= '0;
      slot_req_q <= 1'b0;
      slot_we_q <= 1'b0;
    end else begin
      read_track_q <= {read_track_q[SLOT_RD_LAT-2:0], slot_req_q && !slot_we_q};
      slot_req_q <= result_write || (issue && issue_first);
      slot_we_q <= result_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_addr_q  <= '0;
      slot_wdata_q <= '0;
      slot_wflag_q <= 1'b0;
    end else if (result_write) begin
      slot_addr_q  <= result_bunch_q;
      slot_wdata_q <= {muc, result_x_q};
      slot_wflag_q <= result_dbe_q;
    end else if (issue && issue_first) begin
      slot_addr_q  <= bunch_q;
      slot_wflag_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_return) begin
      x_hold_q <= slot.rdata[MU_W-1:0];
      x_dbe_q  <= slot.rdbe;
    end
  end

  assign slot.req = slot_req_q;
  assign slot.we = slot_we_q;
  assign slot.slot = slot_q;
  assign slot.addr = slot_addr_q;
  assign slot.wdata = slot_wdata_q;
  assign slot.wflag = slot_wflag_q;

  // RESULTS
  always_ff @(posedge clk) begin
    if (!rst_n || ctx.soft_reset || state_q == AG_IDLE) begin
      result_pending_q <= 1'b0;
    end else if (step_end) begin
      result_pending_q <= 1'b1;
    end else if (y_valid) begin
      result_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_end) begin
      result_last_q <= last_pass_q;
      result_dbe_q <= x_dbe_q;
      result_bunch_q <= bunch_q;
      result_x_q <= x_hold_q;
    end
  end

  assign y_round = (Y_W + 1)'(y) + (Y_W + 1)'(1);
  assign y_half = y_round >>> 1;
  assign muc = (y_half > MUC_MAX) ? MUC_W'(MUC_MAX) :
               (y_half < MUC_MIN) ? MUC_W'(MUC_MIN) : MUC_W'(y_half);

  ulm_afterglow_datapath #(
      .RING_W(RING_W)
  ) u_datapath (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (ctx.soft_reset),
      .clear      (state_q == AG_IDLE && job.start),
      .load       (h_ack),
      .load_odd   (h_word[0]),
      .load_pos   (h_pos),
      .load_low   (coef.rdata[H_W-1:0]),
      .load_high  (h_high),
      .ring_last  (ring_last_q),
      .issue      (issue),
      .issue_first(issue_first),
      .issue_last (issue_last),
      .group      (ring_last_q - cycle_q),
      .x          (result_x_q),
      .y          (y),
      .y_valid    (y_valid)
  );

  // COEFFICIENT FETCH
  // A request is dropped for one cycle after its ack, so the store never
  // takes the held request for a second one.
  assign want_h = state_q == AG_LOAD && !h_loaded;
  assign want_fill = state_q != AG_IDLE && state_q != AG_DIVIDE && fill_next_word_q < fill_words_q
                     && !(fill_cur_valid_q && fill_next_valid_q);
  assign h_ack = coef.ack && coef_req_q && coef_live_q && !coef_fill_q;
  assign fill_ack = coef.ack && coef_req_q && coef_live_q && coef_fill_q;
  assign h_word = coef_addr_q[H_COUNT_W-2:0];
  assign h_pos = ring_last_q - RING_W'(h_word >> 1);
  assign h_high = (K_W'({h_word, 1'b0}) + K_W'(2) > k_q) ? '0 : coef.rdata[REG_DATA_W-1:H_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_req_q  <= 1'b0;
      coef_live_q <= 1'b0;
    end else begin
      if (coef_req_q && coef.ack) begin
        coef_req_q <= 1'b0;
      end else if (!coef_req_q && !ctx.soft_reset && (want_h || want_fill)) begin
        coef_req_q  <= 1'b1;
        coef_live_q <= 1'b1;
      end
      if (ctx.soft_reset) begin
        coef_live_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_addr_q <= '0;
      coef_fill_q <= 1'b0;
    end else if (!coef_req_q) begin
      if (want_h) begin
        coef_addr_q <= COEF_ADDR_W'(h_next_q);
        coef_fill_q <= 1'b0;
      end else begin
        coef_addr_q <= COEF_ADDR_W'(COEF_FILL_BASE) + COEF_ADDR_W'(fill_next_word_q);
        coef_fill_q <= 1'b1;
      end
    end
  end

  assign coef.req = coef_req_q;
  assign coef.addr = coef_addr_q;

  // FILLING MASK
  assign fill_consume = result_write && (result_bunch_q[BIT_W-1:0] == '1);

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == AG_IDLE) begin
      h_next_q <= '0;
      fill_next_word_q <= '0;
      fill_cur_valid_q <= 1'b0;
      fill_next_valid_q <= 1'b0;
    end else begin
      if (h_ack) begin
        h_next_q <= h_next_q + 1'b1;
      end
      if (fill_ack) begin
        fill_next_word_q <= fill_next_word_q + 1'b1;
      end
      if (fill_consume) begin
        fill_cur_valid_q  <= fill_next_valid_q || fill_ack;
        fill_next_valid_q <= fill_next_valid_q && fill_ack;
      end else if (fill_ack) begin
        fill_cur_valid_q  <= 1'b1;
        fill_next_valid_q <= fill_cur_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_consume) begin
      if (fill_next_valid_q) begin
        fill_cur_q <= fill_next_q;
        if (fill_ack) begin
          fill_next_q <= coef.rdata;
        end
      end else if (fill_ack) begin
        fill_cur_q <= coef.rdata;
      end
    end else if (fill_ack) begin
      if (fill_cur_valid_q) begin
        fill_next_q <= coef.rdata;
      end else begin
        fill_cur_q <= coef.rdata;
      end
    end
  end

  // PEDESTAL
  always_ff @(posedge clk) begin
    if (!rst_n || ctx.soft_reset) begin
      pedestal_add_q <= 1'b0;
    end else begin
      pedestal_add_q <= result_write && !fill_cur_q[result_bunch_q[BIT_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (result_write) begin
      pedestal_value_q <= muc;
    end
    if (state_q == AG_IDLE) begin
      pedestal_sum_q   <= '0;
      pedestal_count_q <= '0;
    end else if (pedestal_add_q) begin
      pedestal_sum_q   <= pedestal_sum_q + SUM_W'($signed(pedestal_value_q));
      pedestal_count_q <= pedestal_count_q + 1'b1;
    end
  end

  ulm_afterglow_divider #(
      .SUM_W  (SUM_W),
      .COUNT_W(COUNT_W)
  ) u_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (ctx.soft_reset),
      .start   (divider_start),
      .sum     (pedestal_sum_q),
      .count   (pedestal_count_q),
      .done    (divider_done),
      .quotient(divider_quotient)
  );

  assign job.busy = state_q != AG_IDLE;
  assign job.done = state_q == AG_DIVIDE && divider_done;
  assign job.pedestal = divider_quotient;
  assign stat.ag_idle = state_q == AG_IDLE;

  // EVENTS
  // A slot event and a coefficient event can meet in one cycle, so the
  // coefficient event waits one cycle in a holding register.
  assign slot_event = read_return && (slot.rdbe || slot.rsbe);
  assign coef_event = coef.ack && coef_req_q && coef_live_q && coef.disagree;

  always_comb begin
    slot_event_data = '0;
    slot_event_data.code = slot.rdbe ? EV_SLOT_DBE : EV_SLOT_SBE;
    slot_event_data.tag = tag_q;
    slot_event_data.a = 32'(bunch_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctx.soft_reset) begin
      coef_hold_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= slot_event || coef_event || coef_hold_q;
      if (slot_event) begin
        coef_hold_q <= coef_hold_q || coef_event;
      end else begin
        coef_hold_q <= coef_hold_q && coef_event;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (coef_event && !(slot_event && coef_hold_q)) begin
      coef_hold_addr_q <= coef_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_ev_q <= '0;
    end else if (slot_event) begin
      err_ev_q <= slot_event_data;
    end else if (coef_hold_q || coef_event) begin
      err_ev_q <= '0;
      err_ev_q.code <= EV_COEF_LOAD;
      err_ev_q.tag <= tag_q;
      err_ev_q.a <= 32'(coef_hold_q ? coef_hold_addr_q : coef_addr_q);
    end
  end

  assign err.valid = err_valid_q;
  assign err.ev = err_ev_q;

endmodule
