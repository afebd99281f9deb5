// Afterglow recursion of the four template series over the orbit, with the pedestal of the empty bunches.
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
    ulm_cls_if.ag cls,
    ulm_bist_if.ram bist,
    ulm_err_if.src err,
    ulm_stat_if.ag stat,
    ulm_rcv_if.unit rcv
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

  // Every code has even weight, so one flipped bit gives an unused code.
  typedef enum logic [3:0] {
    AG_IDLE   = 4'b0000,
    AG_LOAD   = 4'b0011,
    AG_RUN    = 4'b0101,
    AG_DRAIN  = 4'b0110,
    AG_DIVIDE = 4'b1001,
    AG_REPORT = 4'b1100,
    AG_FAULT  = 4'b1010
  } ag_state_e;

  // parity event fields outside the series
  localparam logic [3:0] FIELD_FILL = 4'd3;
  localparam logic [3:0] FIELD_PEDESTAL = 4'd4;
  localparam logic [3:0] FIELD_RESULT = 4'd6;

  typedef struct packed {
    logic req;
    logic we;
  } slot_control_t;

  typedef struct packed {
    logic [BUNCH_W-1:0] addr;
    logic [SLOT_DATA_W-1:0] wdata;
    logic wflag;
  } slot_word_t;

  ag_state_e state_q;
  logic flush;  // soft reset or reinit
  logic active;
  logic faulted;

  // job settings
  logic [SLOT_SEL_W-1:0] slot_q;
  logic [NTAG_W-1:0] tag_q;
  logic [K_W-1:0] k_q;
  logic [LEN_W-1:0] len_q;
  logic [RING_W-1:0] ring_last_q;  // step length minus one
  logic [H_COUNT_W-1:0] h_words_q;
  logic [FILL_W-1:0] fill_words_q;
  logic job_parity_q;
  logic [K_W-1:0] k_start;
  logic [K_W-1:0] k_groups;
  logic [RING_W-1:0] ring_last_start;
  logic [H_COUNT_W-1:0] h_words_start;
  logic [FILL_W-1:0] fill_words_start;
  localparam logic [RING_W-1:0] RING_LAST_RESET = RING_W'(STEP_MIN - 1);

  // step sequencing
  logic [RING_W-1:0] cycle_q;
  logic [BUNCH_W-1:0] bunch_q;
  logic [LEN_W-1:0] pass_base_q;  // first step of the pass
  logic [LEN_W-1:0] pass_next;
  logic last_pass_q;
  logic [RING_W-1:0] cycle_next;
  logic [BUNCH_W-1:0] bunch_next;
  logic [LEN_W-1:0] pass_base_next;
  logic last_pass_next;
  logic step_parity_q;
  logic step_read_q;  // the read of the step has returned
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
  logic x_parity_q;
  slot_control_t slot_control_q;
  slot_control_t slot_control_next;
  slot_word_t slot_word_q;
  slot_word_t slot_word_next;
  logic slot_word_load;

  // Every copy that disagrees is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic slot_control_mismatch;
  logic slot_word_mismatch;
  logic timeout_mismatch;
  logic series_bad_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // class values of the step
  logic class_read;
  logic class_collision;
  logic class_rvalid;
  ulm_cls_t class_rdata;
  logic class_rsbe;
  logic class_rdbe;
  logic [NTAG_W-1:0] writer_tag;
  logic class_step_read_q;
  logic [MU_W-1:0] a_hold_q[NUM_TEMPLATES];
  logic [NUM_TEMPLATES-1:0] a_hold_parity_q;
  logic [NUM_TEMPLATES-1:0][CLS_N_W-1:0] n_hold_q;
  logic n_hold_parity_q;  // over the counts and the error flag
  logic class_dbe_hold_q;
  logic class_event_q;
  logic class_event_dbe_q;

  // result of the previous step
  logic result_pending_q;
  logic result_last_q;
  logic result_dbe_q;
  logic [BUNCH_W-1:0] result_bunch_q;
  logic [MU_W-1:0] result_x_q;
  logic result_x_parity_q;
  logic result_bunch_parity_q;
  logic [MU_W-1:0] result_a_q[NUM_TEMPLATES];
  logic [NUM_TEMPLATES-1:0] result_a_parity_q;
  logic [NUM_TEMPLATES-1:0][CLS_N_W-1:0] result_n_q;
  logic result_n_parity_q;
  logic result_class_dbe_q;
  logic y_valid;
  logic combine_start;

  // series
  logic signed [Y_W-1:0] series_y[NUM_TEMPLATES];
  logic [NUM_TEMPLATES-1:0] series_y_valid;
  logic [NUM_TEMPLATES-1:0] series_coef_error;
  logic [NUM_TEMPLATES-1:0] series_hist_error;
  logic [NUM_TEMPLATES-1:0] series_pipe_error;
  logic [NUM_TEMPLATES-1:0] series_sum_error;
  logic [NUM_TEMPLATES-1:0] series_input_error_q;  // A_t failed parity
  logic [NUM_TEMPLATES-1:0] series_error;
  logic [NUM_TEMPLATES-1:0] series_bad;  // sticky for the job
  logic [NUM_TEMPLATES-1:0] series_bad_next;

  // combination, two copies
  logic [5:0] combine_stages;
  logic [5:0] check_stages;
  logic combine_valid;
  logic check_valid;
  logic [MUC_W-1:0] muc;
  logic [MUC_W-1:0] check_muc;
  logic [NUM_TEMPLATES-1:0] took;
  logic [NUM_TEMPLATES-1:0] check_took;
  logic combine_dbe;
  logic check_dbe;
  logic combine_n_error;
  logic check_n_error;
  logic combine_mismatch;
  logic combine_busy;

  // slot write
  logic [BUNCH_W-1:0] write_bunch_q;
  logic [MU_W-1:0] write_x_q;
  logic write_dbe_q;
  logic write_parity_q;
  logic write_info_error;
  logic write_due_q;
  logic write_due_check_q;
  logic write_wait_q;
  logic write_wait_check_q;
  logic write_blocked;
  logic write_flag;
  logic series_marked;
  logic result_bad_q;  // the word to write failed a check
  logic result_late_q;  // a check failed in the cycle of the write
  logic result_error;
  logic result_write;

  // coefficient and filling-mask fetch
  logic h_loaded;
  logic h_load;
  logic h_load_odd;
  logic [TPL_W-1:0] h_tpl;
  logic [RING_W-1:0] h_pos;
  logic [H_W-1:0] h_high;
  logic fill_ready;
  logic result_empty;
  logic [COEF_ADDR_W-1:0] coef_event_addr;
  logic fetch_illegal;

  // pedestal
  logic pedestal_add_q;
  logic [MUC_W-1:0] pedestal_value_q;
  logic signed [SUM_W-1:0] pedestal_sum_q;
  logic [COUNT_W-1:0] pedestal_count_q;
  logic signed [SUM_W-1:0] pedestal_sum_next;
  logic [COUNT_W-1:0] pedestal_count_next;
  logic signed [SUM_W-1:0] pedestal_sum_copy;
  logic [COUNT_W-1:0] pedestal_count_copy;
  logic divider_start;
  logic divider_done;
  logic [MUC_W-1:0] divider_quotient;
  logic divider_busy;
  logic divider_illegal;
  logic check_done;
  logic [MUC_W-1:0] check_quotient;
  logic check_busy;
  logic check_illegal;

  // checks
  logic fill_error;
  logic pedestal_error_q;
  logic pedestal_mark_error;
  logic quotient_error;
  logic state_known;
  logic job_error;
  logic step_error;
  logic combination_error;
  logic illegal_q;
  logic timeout;
  logic fault_q;
  logic timeout_q;
  logic parity_fail;
  logic events_quiet;  // no event waiting or on the port
  logic [3:0] parity_field;

  // events
  logic slot_event;
  logic coef_event;

  // JOB SETTINGS
  assign flush = ctx.soft_reset || rcv.reinit;
  assign k_start = (cfg.cfg.afterglow_k > K_W'(K_MAX)) ? K_W'(K_MAX) : cfg.cfg.afterglow_k;
  assign k_groups = (k_start + K_W'(NUM_LANES - 1)) >> $clog2(NUM_LANES);
  assign ring_last_start = RING_W'((k_groups > K_W'(STEP_MIN)) ? k_groups - 1'b1 :
                                   K_W'(STEP_MIN - 1));
  assign h_words_start = H_COUNT_W'((k_start + 1'b1) >> 1);
  assign fill_words_start = FILL_W'((cfg.cfg.orbit_len + LEN_W'(REG_DATA_W - 1)) >> BIT_W);

  // The settings are cleared by a reinit as well, because a flipped setting
  // would otherwise raise the fault again as soon as the reinit ends it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_q <= '0;
      tag_q <= '0;
      k_q <= '0;
      len_q <= '0;
      ring_last_q <= RING_LAST_RESET;
      h_words_q <= '0;
      fill_words_q <= '0;
      job_parity_q <= ^RING_LAST_RESET;
    end else if (state_q == AG_IDLE && job.start) begin
      slot_q <= job.slot;
      tag_q <= job.tag;
      k_q <= k_start;
      len_q <= cfg.cfg.orbit_len;
      ring_last_q <= ring_last_start;
      h_words_q <= h_words_start;
      fill_words_q <= fill_words_start;
      job_parity_q <= ^{job.slot, job.tag, k_start, cfg.cfg.orbit_len, ring_last_start,
                        h_words_start, fill_words_start};
    end
  end

  // STATE
  assign orbit_end = bunch_q == BUNCH_W'(len_q - 1'b1);
  assign divider_start = state_q == AG_DRAIN && !result_pending_q && !combine_busy &&
                         !pedestal_add_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= AG_IDLE;
    end else if (fault_q) begin
      state_q <= AG_FAULT;
    end else begin
      case (state_q)
        AG_IDLE: begin
          if (job.start) begin
            state_q <= AG_LOAD;
          end
        end
        AG_LOAD: begin
          if (h_loaded && fill_ready) begin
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
          if (divider_done && check_done) begin
            state_q <= AG_REPORT;
          end
        end
        AG_REPORT: begin
          if (events_quiet) begin
            state_q <= AG_IDLE;
          end
        end
        default: state_q <= AG_FAULT;
      endcase
    end
  end

  assign active = state_q inside {AG_LOAD, AG_RUN, AG_DRAIN, AG_DIVIDE, AG_REPORT};

  // STEP SEQUENCING
  assign issue = state_q == AG_RUN;
  assign issue_first = cycle_q == '0;
  assign issue_last = cycle_q == ring_last_q;
  assign step_end = issue && issue_last;
  assign pass_next = pass_base_q + len_q;

  always_comb begin
    cycle_next = cycle_q;
    bunch_next = bunch_q;
    pass_base_next = pass_base_q;
    last_pass_next = last_pass_q;
    if (state_q == AG_IDLE) begin
      cycle_next = '0;
      bunch_next = '0;
      pass_base_next = '0;
      last_pass_next = k_start == '0;
    end else if (issue) begin
      cycle_next = issue_last ? '0 : cycle_q + 1'b1;
      if (issue_last) begin
        bunch_next = orbit_end ? '0 : bunch_q + 1'b1;
        if (orbit_end) begin
          pass_base_next = pass_next;
          last_pass_next = pass_next >= LEN_W'(k_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cycle_q <= '0;
      bunch_q <= '0;
      pass_base_q <= '0;
      last_pass_q <= 1'b0;
      step_parity_q <= 1'b0;
    end else begin
      cycle_q <= cycle_next;
      bunch_q <= bunch_next;
      pass_base_q <= pass_base_next;
      last_pass_q <= last_pass_next;
      step_parity_q <= ^{cycle_next, bunch_next, pass_base_next, last_pass_next};
    end
  end

  // SLOT ACCESS
  // Reads go out in the second cycle of a step and return in the fifth. A
  // result is written once its combination is done, one cycle later when
  // that would meet the read of a step.
  assign read_return  = read_track_q[SLOT_RD_LAT-1] && slot.rvalid;
  assign write_blocked = issue && issue_first;
  assign result_write = (write_due_q && !write_blocked) || write_wait_q;
  assign result_error = result_write && result_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_track_q <= '0;
      step_read_q  <= 1'b0;
    end else begin
      read_track_q <= {read_track_q[SLOT_RD_LAT-2:0], slot_control_q.req && !slot_control_q.we};
      if (step_end) begin
        step_read_q <= 1'b0;
      end else if (read_return) begin
        step_read_q <= 1'b1;
      end
    end
  end

  // The request and the word go out through voters, because a flipped address
  // or data bit would land in the slot unchecked.
  assign slot_control_next = flush ? '0 : '{
          req: (result_write && !result_bad_q) || (issue && issue_first),
          we: result_write && !result_bad_q
      };

  ulm_tmr_reg #(
      .WIDTH($bits(slot_control_t))
  ) u_slot_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (slot_control_next),
      .q       (slot_control_q),
      .mismatch(slot_control_mismatch)
  );

  assign slot_word_load = result_write || (issue && issue_first);

  always_comb begin
    slot_word_next = slot_word_q;
    if (result_write) begin
      slot_word_next = '{addr: write_bunch_q, wdata: {muc, write_x_q}, wflag: write_flag};
    end else begin
      slot_word_next.addr  = bunch_q;
      slot_word_next.wflag = 1'b0;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(slot_word_t))
  ) u_slot_word (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (slot_word_load),
      .wdata   (slot_word_next),
      .q       (slot_word_q),
      .mismatch(slot_word_mismatch)
  );

  always_ff @(posedge clk) begin
    if (read_return) begin
      x_hold_q   <= slot.rdata[MU_W-1:0];
      x_dbe_q    <= slot.rdbe;
      x_parity_q <= ^{slot.rdbe, slot.rdata[MU_W-1:0]};
    end
  end

  // A faulted unit writes nothing, including a request already registered.
  assign slot.req = slot_control_q.req && !faulted;
  assign slot.we = slot_control_q.we;
  assign slot.slot = slot_q;
  assign slot.addr = slot_word_q.addr;
  assign slot.wdata = slot_word_q.wdata;
  assign slot.wflag = slot_word_q.wflag;

  // CLASS VALUES
  // The class RAM is read in the first cycle of a step, and its word is
  // decoded and held two cycles later, one cycle ahead of the slot word.
  assign class_read = issue && issue_first;

  ulm_afterglow_class u_class (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .cls       (cls),
      .bist      (bist),
      .read      (class_read),
      .read_bunch(bunch_q),
      .collision (class_collision),
      .rvalid    (class_rvalid),
      .rdata     (class_rdata),
      .rsbe      (class_rsbe),
      .rdbe      (class_rdbe),
      .writer_tag(writer_tag)
  );

  always_ff @(posedge clk) begin
    if (class_rvalid) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        a_hold_q[t] <= class_rdata.a[t];
        a_hold_parity_q[t] <= ^class_rdata.a[t];
      end
      n_hold_q <= class_rdata.n;
      class_dbe_hold_q <= class_rdbe;
      n_hold_parity_q <= ^{class_rdbe, class_rdata.n};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      class_step_read_q <= 1'b0;
      class_event_q <= 1'b0;
      class_event_dbe_q <= 1'b0;
    end else begin
      if (step_end) begin
        class_step_read_q <= 1'b0;
      end else if (class_rvalid) begin
        class_step_read_q <= 1'b1;
      end
      class_event_q <= class_rvalid && (class_rsbe || class_rdbe);
      class_event_dbe_q <= class_rdbe;
    end
  end

  // RESULTS
  always_ff @(posedge clk) begin
    if (!rst_n || flush || state_q == AG_IDLE) begin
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
      result_x_parity_q <= x_parity_q;
      result_bunch_parity_q <= ^{last_pass_q, bunch_q};
      result_a_q <= a_hold_q;
      result_a_parity_q <= a_hold_parity_q;
      result_n_q <= n_hold_q;
      result_n_parity_q <= n_hold_parity_q;
      result_class_dbe_q <= class_dbe_hold_q;
    end
  end

  // SERIES
  assign y_valid = series_y_valid[0];

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_series
    ulm_afterglow_datapath #(
        .RING_W(RING_W)
    ) u_datapath (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .clear      ((state_q == AG_IDLE && job.start) || flush),
        .load       (h_load && h_tpl == TPL_W'(t)),
        .load_odd   (h_load_odd),
        .load_pos   (h_pos),
        .load_low   (coef.rdata[H_W-1:0]),
        .load_high  (h_high),
        .ring_last  (ring_last_q),
        .issue      (issue),
        .issue_first(issue_first),
        .issue_last (issue_last),
        .group      (ring_last_q - cycle_q),
        .x          (result_a_q[t]),
        .y          (series_y[t]),
        .y_valid    (series_y_valid[t]),
        .coef_error (series_coef_error[t]),
        .hist_error (series_hist_error[t]),
        .pipe_error (series_pipe_error[t]),
        .sum_error  (series_sum_error[t])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      series_input_error_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        series_input_error_q[t] <= result_pending_q && (^{result_a_parity_q[t], result_a_q[t]});
      end
    end
  end

  assign series_error = series_coef_error | series_hist_error | series_pipe_error |
                        series_sum_error | series_input_error_q;

  // The marks are voted, because a cleared one would let a bunch that took a
  // failed series out trusted.
  always_comb begin
    series_bad_next = series_bad | (active ? series_error : '0);
    if (flush || (state_q == AG_IDLE && job.start)) begin
      series_bad_next = '0;
    end
  end

  ulm_tmr_reg #(
      .WIDTH(NUM_TEMPLATES)
  ) u_series_bad (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (series_bad_next),
      .q       (series_bad),
      .mismatch(series_bad_mismatch)
  );

  // COMBINATION
  // Two copies combine the last pass, and the word is written only when they
  // agree. The check copy also feeds the second pedestal sum.
  assign combine_start = y_valid && result_pending_q && result_last_q;

  ulm_afterglow_combine u_combine (
      .clk      (clk),
      .reset    (!rst_n || flush || state_q == AG_IDLE),
      .in_valid (combine_start),
      .y        (series_y),
      .n        (result_n_q),
      .dbe      (result_class_dbe_q),
      .n_parity (result_n_parity_q),
      .stages   (combine_stages),
      .out_valid(combine_valid),
      .muc      (muc),
      .took     (took),
      .out_dbe  (combine_dbe),
      .n_error  (combine_n_error)
  );

  ulm_afterglow_combine u_combine_check (
      .clk      (clk),
      .reset    (!rst_n || flush || state_q == AG_IDLE),
      .in_valid (combine_start),
      .y        (series_y),
      .n        (result_n_q),
      .dbe      (result_class_dbe_q),
      .n_parity (result_n_parity_q),
      .stages   (check_stages),
      .out_valid(check_valid),
      .muc      (check_muc),
      .took     (check_took),
      .out_dbe  (check_dbe),
      .n_error  (check_n_error)
  );

  assign combine_mismatch = {muc, took, combine_dbe} != {check_muc, check_took, check_dbe};
  assign combine_busy = combine_stages != '0 || write_due_q || write_wait_q;

  // SLOT WORD
  // The bunch, raw value and slot error flag wait here for the combination,
  // with one parity bit over them formed from those of the step result.
  always_ff @(posedge clk) begin
    if (combine_start) begin
      write_bunch_q <= result_bunch_q;
      write_x_q <= result_x_q;
      write_dbe_q <= result_dbe_q;
      write_parity_q <= result_x_parity_q ^ result_bunch_parity_q ^ 1'b1;
    end
  end

  assign write_info_error = ^{write_parity_q, write_dbe_q, write_x_q, write_bunch_q};

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state_q == AG_IDLE) begin
      write_due_q <= 1'b0;
      write_due_check_q <= 1'b0;
      write_wait_q <= 1'b0;
      write_wait_check_q <= 1'b0;
      result_bad_q <= 1'b0;
      result_late_q <= 1'b0;
    end else begin
      write_due_q <= combine_valid;
      write_due_check_q <= check_valid;
      write_wait_q <= write_due_q && write_blocked;
      write_wait_check_q <= write_due_check_q && write_blocked;
      if (combine_valid) begin
        result_bad_q <= write_info_error || combine_n_error || check_n_error || combine_mismatch;
      end
      result_late_q <= result_write && !result_bad_q && (write_info_error || combine_mismatch);
    end
  end

  assign series_marked = (took & series_bad) != '0;
  assign write_flag = write_dbe_q || combine_dbe || series_marked;

  // COEFFICIENT AND FILLING-MASK FETCH
  ulm_afterglow_fetch #(
      .RING_W   (RING_W),
      .H_COUNT_W(H_COUNT_W),
      .FILL_W   (FILL_W)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .idle        (state_q == AG_IDLE),
      .loading     (state_q == AG_LOAD),
      .fetching    (state_q inside {AG_LOAD, AG_RUN, AG_DRAIN}),
      .k           (k_q),
      .ring_last   (ring_last_q),
      .len         (len_q),
      .h_words     (h_words_q),
      .fill_words  (fill_words_q),
      .result_write(result_write),
      .result_bunch(write_bunch_q),
      .coef        (coef),
      .h_loaded    (h_loaded),
      .load        (h_load),
      .load_tpl    (h_tpl),
      .load_odd    (h_load_odd),
      .load_pos    (h_pos),
      .load_high   (h_high),
      .fill_ready  (fill_ready),
      .empty       (result_empty),
      .coef_event  (coef_event),
      .coef_addr   (coef_event_addr),
      .illegal     (fetch_illegal),
      .fill_error  (fill_error)
  );

  // PEDESTAL
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pedestal_add_q <= 1'b0;
    end else begin
      pedestal_add_q <= result_write && result_empty;
    end
  end

  always_comb begin
    pedestal_sum_next   = pedestal_sum_q;
    pedestal_count_next = pedestal_count_q;
    if (state_q == AG_IDLE) begin
      pedestal_sum_next   = '0;
      pedestal_count_next = '0;
    end else if (pedestal_add_q) begin
      pedestal_sum_next   = pedestal_sum_q + SUM_W'($signed(pedestal_value_q));
      pedestal_count_next = pedestal_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_write) begin
      pedestal_value_q <= muc;
    end
    pedestal_sum_q   <= pedestal_sum_next;
    pedestal_count_q <= pedestal_count_next;
  end

  // The sum and count are kept twice and compared, because a parity bit formed behind the adder
  // did not fit in the cycle. The copy takes its own add flag and value, so that an upset in
  // either of them shows as a difference as well.
  ulm_afterglow_pedestal_copy #(
      .VALUE_W(MUC_W),
      .SUM_W  (SUM_W),
      .COUNT_W(COUNT_W)
  ) u_pedestal_copy (
      .clk       (clk),
      .reset     (!rst_n || flush),
      .clear     (state_q == AG_IDLE),
      .load      (result_write),
      .add_next  (result_write && result_empty),
      .value_next($signed(check_muc)),
      .sum       (pedestal_sum_copy),
      .count     (pedestal_count_copy)
  );

  // Two dividers work on the same sum. A quotient that differs means that one
  // of them was upset, and the pedestal is then untrusted.
  ulm_afterglow_divider #(
      .SUM_W  (SUM_W),
      .COUNT_W(COUNT_W)
  ) u_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (divider_start),
      .sum     (pedestal_sum_q),
      .count   (pedestal_count_q),
      .done    (divider_done),
      .quotient(divider_quotient),
      .busy    (divider_busy),
      .illegal (divider_illegal)
  );

  ulm_afterglow_divider #(
      .SUM_W  (SUM_W),
      .COUNT_W(COUNT_W)
  ) u_divider_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (divider_start),
      .sum     (pedestal_sum_q),
      .count   (pedestal_count_q),
      .done    (check_done),
      .quotient(check_quotient),
      .busy    (check_busy),
      .illegal (check_illegal)
  );

  assign quotient_error = state_q == AG_DIVIDE && divider_done && check_done &&
                          divider_quotient != check_quotient;

  assign job.busy = state_q != AG_IDLE || fault_q;
  // The job ends once its events are out, so that the map holds a parity
  // failure found by the quotient compare before the record is sent.
  assign job.done = state_q == AG_REPORT && events_quiet && !fault_q;
  assign job.pedestal = divider_quotient;
  assign stat.ag_idle = !job.busy;
  assign stat.ag_reload = state_q == AG_LOAD;

  // PARITY CHECKS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pedestal_error_q <= 1'b0;
    end else begin
      pedestal_error_q <= state_q inside {AG_RUN, AG_DRAIN, AG_DIVIDE} &&
                          ({pedestal_sum_q, pedestal_count_q} != {pedestal_sum_copy, pedestal_count_copy});
    end
  end

  // An empty bunch that took a failed series moves the pedestal, and with it
  // every corrected value.
  assign pedestal_mark_error = result_write && result_empty && series_marked;

  assign parity_fail = fill_error || pedestal_error_q || quotient_error || pedestal_mark_error ||
                       result_error || result_late_q;

  always_comb begin
    if (fill_error) begin
      parity_field = FIELD_FILL;
    end else if (pedestal_error_q || quotient_error || pedestal_mark_error) begin
      parity_field = FIELD_PEDESTAL;
    end else begin
      parity_field = FIELD_RESULT;
    end
  end

  // STATE CHECKS
  assign state_known = state_q inside {
      AG_IDLE, AG_LOAD, AG_RUN, AG_DRAIN, AG_DIVIDE, AG_REPORT, AG_FAULT
  };
  assign job_error = ^{job_parity_q, slot_q, tag_q, k_q, len_q, ring_last_q, h_words_q,
                       fill_words_q};
  assign step_error = ^{step_parity_q, cycle_q, bunch_q, pass_base_q, last_pass_q};

  always_comb begin
    combination_error = 1'b0;
    if (result_pending_q && !(state_q inside {AG_RUN, AG_DRAIN, AG_FAULT})) begin
      combination_error = 1'b1;
    end
    if ((y_valid && !result_pending_q) || (step_end && result_pending_q && !y_valid)) begin
      combination_error = 1'b1;
    end
    if (issue && (cycle_q > ring_last_q || LEN_W'(bunch_q) >= len_q)) begin
      combination_error = 1'b1;
    end
    if ((read_return && step_read_q) || (step_end && !step_read_q)) begin
      combination_error = 1'b1;
    end
    if (read_track_q[SLOT_RD_LAT-1] && !slot.rvalid) begin
      combination_error = 1'b1;
    end
    if (state_q == AG_DIVIDE && !divider_busy && !divider_done) begin
      combination_error = 1'b1;
    end
    if ((divider_busy || check_busy) && !(state_q inside {AG_DIVIDE, AG_FAULT})) begin
      combination_error = 1'b1;
    end
    if (divider_done != check_done || divider_illegal || check_illegal) begin
      combination_error = 1'b1;
    end
    if (series_y_valid != {NUM_TEMPLATES{y_valid}}) begin
      combination_error = 1'b1;
    end
    if (combine_stages != check_stages || write_due_q != write_due_check_q ||
        write_wait_q != write_wait_check_q || (write_wait_q && write_blocked)) begin
      combination_error = 1'b1;
    end
    if (combine_busy && !(state_q inside {AG_RUN, AG_DRAIN, AG_FAULT})) begin
      combination_error = 1'b1;
    end
    if ((class_rvalid && class_step_read_q) || (step_end && !class_step_read_q)) begin
      combination_error = 1'b1;
    end
    // A readout that starts or writes while a correction runs ends that
    // correction, so that no job takes another nibble's values.
    if (((cls.start || cls.we) && state_q != AG_IDLE) || class_collision) begin
      combination_error = 1'b1;
    end
    if (active && tag_q != writer_tag) begin
      combination_error = 1'b1;
    end
  end

  // FAULT
  // The fault is held both in fault_q and in the FAULT state, so that one
  // flipped bit can neither clear it nor leave the unit stuck past a reinit.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      illegal_q <= 1'b0;
      fault_q   <= 1'b0;
    end else begin
      illegal_q <= !state_known || job_error || step_error || fetch_illegal || combination_error;
      fault_q   <= fault_q || illegal_q || timeout;
    end
  end

  // The flag is triplicated, because it stays set until the reinit and would
  // otherwise turn a later illegal state into a timeout.
  ulm_tmr_reg #(
      .WIDTH(1)
  ) u_timeout (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (flush || (!faulted && timeout && !illegal_q)),
      .wdata   (!flush),
      .q       (timeout_q),
      .mismatch(timeout_mismatch)
  );

  assign faulted = fault_q || state_q == AG_FAULT;
  assign rcv.fault = faulted;
  assign rcv.timeout = timeout_q;
  assign rcv.tag = tag_q;

  ulm_afterglow_guard #(
      .RING_W(RING_W)
  ) u_guard (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (state_q == AG_IDLE && job.start),
      .active      (active),
      .len         (len_q),
      .ring_last   (ring_last_q),
      .k           (k_q),
      .timeout     (timeout),
      .tag         (tag_q),
      .bunch       (bunch_q),
      .slot_event  (slot_event || class_event_q),
      .slot_rdbe   (class_event_q ? class_event_dbe_q : slot.rdbe),
      .coef_event  (coef_event),
      .coef_addr   (coef_event_addr),
      .parity_fail (parity_fail && active),
      .parity_field(parity_field),
      .series_fail (active ? series_error : '0),
      .events_quiet(events_quiet),
      .err_valid   (err.valid),
      .err_ev      (err.ev)
  );

  assign slot_event = read_return && (slot.rdbe || slot.rsbe);

endmodule
