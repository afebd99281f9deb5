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
    input  logic                         slot_event,    // slot read with an error
    input  logic                         slot_rdbe,
    input  logic                         coef_event,
    input  logic       [COEF_ADDR_W-1:0] coef_addr,
    input  logic                         parity_fail,
    input  logic       [            3:0] parity_field,
    output logic                         events_quiet,
    output logic                         err_valid,
    output ulm_event_t                   err_ev
);

  localparam int PERIOD_W = RING_W + 1;
  localparam int PASS_CYCLES_W = LEN_W + PERIOD_W;
  localparam int BOUND_W = LEN_W + PERIOD_W + 2;
  localparam int MARGIN = 2048;  // load, drain and divide
  localparam int INDEX_W = 24;

  logic [PASS_CYCLES_W-1:0] pass_cycles_q;
  logic [BOUND_W-1:0] job_cycles;
  logic [BOUND_W-1:0] bound_q;
  logic [BOUND_W-1:0] elapsed_q;
  logic coef_hold;
  logic [COEF_ADDR_W-1:0] coef_hold_addr_q;
  logic parity_seen_q;
  logic parity_pending_q;
  logic [3:0] parity_field_q;
  logic [BUNCH_W-1:0] parity_bunch_q;
  logic parity_send;

  // PROGRESS BOUND
  // The bound is Q passes of L steps of P cycles plus a margin, with
  // Q = 1 + ceil(K / L) taken as at most 3, which holds for L >= 64. It is
  // recomputed every cycle from the job settings, so an upset in it lasts one
  // cycle.
  assign job_cycles = BOUND_W'(pass_cycles_q) +
                     ((k != '0) ? BOUND_W'(pass_cycles_q) : '0) +
                     ((LEN_W'(k) > len) ? BOUND_W'(pass_cycles_q) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_cycles_q <= '0;
      bound_q <= BOUND_W'(MARGIN);
    end else begin
      pass_cycles_q <= PASS_CYCLES_W'(len) * PASS_CYCLES_W'(PERIOD_W'(ring_last) + PERIOD_W'(1));
      bound_q <= job_cycles + BOUND_W'(MARGIN);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !active) begin
      elapsed_q <= '0;
      timeout   <= 1'b0;
    end else begin
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      timeout <= elapsed_q > bound_q;
    end
  end

  // PARITY EVENT
  // One EV_PARITY per job, for the first failure. It waits for a cycle free
  // of slot and coefficient events.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      parity_seen_q <= 1'b0;
      parity_pending_q <= 1'b0;
    end else begin
      if (parity_fail && !parity_seen_q) begin
        parity_seen_q <= 1'b1;
        parity_pending_q <= 1'b1;
      end else if (parity_send) begin
        parity_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (parity_fail && !parity_seen_q) begin
      parity_field_q <= parity_field;
      parity_bunch_q <= bunch;
    end
  end

  // EVENT OUTPUT
  // A slot event and a coefficient event can meet in one cycle, so the
  // coefficient event waits one cycle in a holding register.
  assign parity_send  = parity_pending_q && !slot_event && !coef_event && !coef_hold;
  assign events_quiet = !parity_pending_q && !err_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      coef_hold <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      err_valid <= slot_event || coef_event || coef_hold || parity_send;
      if (slot_event) begin
        coef_hold <= coef_hold || coef_event;
      end else begin
        coef_hold <= coef_hold && coef_event;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (coef_event && !(slot_event && coef_hold)) begin
      coef_hold_addr_q <= coef_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_ev <= '0;
    end else if (slot_event) begin
      err_ev <= '0;
      err_ev.code <= slot_rdbe ? EV_SLOT_DBE : EV_SLOT_SBE;
      err_ev.tag <= tag;
      err_ev.a <= 32'(bunch);
    end else if (coef_hold || coef_event) begin
      err_ev <= '0;
      err_ev.code <= EV_COEF_LOAD;
      err_ev.tag <= tag;
      err_ev.a <= 32'(coef_hold ? coef_hold_addr_q : coef_addr);
    end else if (parity_send) begin
      err_ev <= '0;
      err_ev.code <= EV_PARITY;
      err_ev.tag <= tag;
      err_ev.a <= {UNIT_AG, parity_field_q, INDEX_W'(parity_bunch_q)};
    end
  end

endmodule
