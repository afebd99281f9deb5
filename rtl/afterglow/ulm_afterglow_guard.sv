// Progress bound and event output of the afterglow unit.
module ulm_afterglow_guard
  import ulm_pkg::*;
#(
    parameter int RING_W = 5
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         start,         // job accepted
    input  logic                         active,        // job between start and done
    input  logic       [      LEN_W-1:0] len,
    input  logic       [     RING_W-1:0] ring_last,     // step length minus one
    input  logic       [        K_W-1:0] k,
    output logic                         timeout,
    input  logic       [     NTAG_W-1:0] tag,
    input  logic       [    BUNCH_W-1:0] bunch,         // step in progress
    input  logic                         slot_event,    // slot or class read with an error
    input  logic                         slot_rdbe,
    input  logic                         coef_event,
    input  logic       [COEF_ADDR_W-1:0] coef_addr,
    input  logic                         parity_fail,
    input  logic       [            3:0] parity_field,
    input  logic       [NUM_TEMPLATES-1:0] series_fail,
    output logic                         events_quiet,
    output logic                         err_valid,
    output ulm_event_t                   err_ev
);

  localparam int PERIOD_W = RING_W + 1;
  localparam int PASS_CYCLES_W = LEN_W + PERIOD_W;
  localparam int BOUND_W = LEN_W + PERIOD_W + 2;
  localparam int MARGIN = 2048;  // load of template 0, drain and divide
  localparam int RELOAD_WORD_CYCLES = 8;
  localparam int RELOAD_MARGIN = (NUM_TEMPLATES - 1) * H_WORDS * RELOAD_WORD_CYCLES;

  localparam int A_HIGH_W = 8;  // unit and field of EV_PARITY
  localparam int A_LOW_W = (COEF_ADDR_W > BUNCH_W) ? COEF_ADDR_W : BUNCH_W;  // bunch or word

  typedef struct packed {
    logic seen;
    logic pending;
    logic [3:0] field;
    logic [BUNCH_W-1:0] bunch;
    logic [NUM_TEMPLATES-1:0] series_seen;
    logic [NUM_TEMPLATES-1:0] series_pending;
  } parity_state_t;

  typedef struct packed {
    logic valid;
    ulm_ev_e code;
    logic [NTAG_W-1:0] tag;
    logic [A_HIGH_W-1:0] a_high;
    logic [A_LOW_W-1:0] a_low;
    logic coef_hold;
    logic [COEF_ADDR_W-1:0] coef_hold_addr;
  } event_state_t;

  logic [PASS_CYCLES_W-1:0] pass_cycles_q;
  logic [BOUND_W-1:0] job_cycles;
  logic [BOUND_W-1:0] bound_q;
  logic [BOUND_W-1:0] elapsed;
  logic [BOUND_W-1:0] elapsed_next;
  logic over_q;
  logic over_seen_q;
  parity_state_t parity_q;
  parity_state_t parity_next;
  event_state_t event_q;
  event_state_t event_next;
  logic coef_hold;
  logic parity_ready;
  logic parity_send;
  logic series_send;
  logic [TPL_W-1:0] series_index;

  // Every copy that disagrees is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic elapsed_mismatch;
  logic parity_mismatch;
  logic event_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // PROGRESS BOUND
  // The bound is Q passes of L steps of P cycles plus a margin that holds the reload, with
  // Q = 1 + ceil(K / L) taken as at most 3, which holds for L >= 64. It is
  // recomputed every cycle from the job settings, so an upset in it or in the
  // compare lasts one cycle. The timeout needs the compare to hold in two
  // cycles in a row, so such an upset cannot raise it.
  assign job_cycles = BOUND_W'(pass_cycles_q) +
                     ((k != '0) ? BOUND_W'(pass_cycles_q) : '0) +
                     ((LEN_W'(k) > len) ? BOUND_W'(pass_cycles_q) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_cycles_q <= '0;
      bound_q <= BOUND_W'(MARGIN + RELOAD_MARGIN);
    end else begin
      pass_cycles_q <= PASS_CYCLES_W'(len) * PASS_CYCLES_W'(PERIOD_W'(ring_last) + PERIOD_W'(1));
      bound_q <= job_cycles + BOUND_W'(MARGIN + RELOAD_MARGIN);
    end
  end

  // elapsed cycles, saturating
  always_comb begin
    elapsed_next = elapsed;
    if (flush || !active) begin
      elapsed_next = '0;
    end else if (elapsed != '1) begin
      elapsed_next = elapsed + 1'b1;
    end
  end

  ulm_tmr_reg #(
      .WIDTH(BOUND_W)
  ) u_elapsed (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (elapsed_next),
      .q       (elapsed),
      .mismatch(elapsed_mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !active) begin
      over_q <= 1'b0;
      over_seen_q <= 1'b0;
    end else begin
      over_q <= elapsed > bound_q;
      over_seen_q <= over_q;
    end
  end

  assign timeout = over_q && over_seen_q;

  // PARITY EVENTS
  // One EV_PARITY per job for the first failure outside the series, and one
  // for each series that fails. They wait for a cycle free of slot and
  // coefficient events.
  always_comb begin
    series_index = '0;
    for (int t = NUM_TEMPLATES - 1; t >= 0; t--) begin
      if (parity_q.series_pending[t]) series_index = TPL_W'(t);
    end
  end

  always_comb begin
    parity_next = parity_q;
    if (flush || start) begin
      parity_next.seen = 1'b0;
      parity_next.pending = 1'b0;
      parity_next.series_seen = '0;
      parity_next.series_pending = '0;
    end else begin
      if (parity_fail && !parity_q.seen) begin
        parity_next.seen = 1'b1;
        parity_next.pending = 1'b1;
        parity_next.field = parity_field;
        parity_next.bunch = bunch;
      end else if (parity_send) begin
        parity_next.pending = 1'b0;
      end
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        if (series_fail[t] && !parity_q.series_seen[t]) begin
          parity_next.series_seen[t] = 1'b1;
          parity_next.series_pending[t] = 1'b1;
        end else if (series_send && series_index == TPL_W'(t)) begin
          parity_next.series_pending[t] = 1'b0;
        end
      end
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(parity_state_t))
  ) u_parity (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (parity_next),
      .q       (parity_q),
      .mismatch(parity_mismatch)
  );

  // EVENT OUTPUT
  // A slot event and a coefficient event can meet in one cycle, so the
  // coefficient event waits one cycle in a holding register.
  assign parity_ready = !slot_event && !coef_event && !coef_hold;
  assign parity_send = parity_ready && parity_q.pending;
  assign series_send = parity_ready && !parity_q.pending && parity_q.series_pending != '0;
  assign events_quiet = !parity_q.pending && parity_q.series_pending == '0 && !event_q.valid;

  always_comb begin
    event_next = event_q;
    event_next.valid = slot_event || coef_event || event_q.coef_hold || parity_send || series_send;
    if (slot_event) begin
      event_next.coef_hold = event_q.coef_hold || coef_event;
    end else begin
      event_next.coef_hold = event_q.coef_hold && coef_event;
    end
    if (coef_event && !(slot_event && event_q.coef_hold)) begin
      event_next.coef_hold_addr = coef_addr;
    end

    if (slot_event) begin
      event_next.code = slot_rdbe ? EV_SLOT_DBE : EV_SLOT_SBE;
      event_next.tag = tag;
      event_next.a_high = '0;
      event_next.a_low = A_LOW_W'(bunch);
    end else if (event_q.coef_hold || coef_event) begin
      event_next.code = EV_COEF_LOAD;
      event_next.tag = tag;
      event_next.a_high = '0;
      event_next.a_low = A_LOW_W'(event_q.coef_hold ? event_q.coef_hold_addr : coef_addr);
    end else if (parity_send) begin
      event_next.code = EV_PARITY;
      event_next.tag = tag;
      event_next.a_high = {UNIT_AG, parity_q.field};
      event_next.a_low = A_LOW_W'(parity_q.bunch);
    end else if (series_send) begin
      event_next.code = EV_PARITY;
      event_next.tag = tag;
      event_next.a_high = {UNIT_AG, AG_FIELD_SERIES};
      event_next.a_low = A_LOW_W'(series_index);
    end

    if (flush) begin
      event_next.valid = 1'b0;
      event_next.coef_hold = 1'b0;
    end
  end

  // The event leaves through the voter, because a flipped code or tag would be
  // counted in the map of another nibble.
  ulm_tmr_reg #(
      .WIDTH($bits(event_state_t))
  ) u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (event_next),
      .q       (event_q),
      .mismatch(event_mismatch)
  );

  assign err_valid = event_q.valid;
  assign coef_hold = event_q.coef_hold;

  always_comb begin
    err_ev = '0;
    err_ev.code = event_q.code;
    err_ev.tag = event_q.tag;
    err_ev.a = {event_q.a_high, (32 - A_HIGH_W - A_LOW_W)'(0), event_q.a_low};
  end

endmodule
