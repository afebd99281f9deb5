// Illegal slot combinations and the progress bound of the formatter's processing side.
module ulm_fmt_guard #(
    parameter int SLOT_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_legal,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_fill,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_correct,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_send,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] send_owned,  // slot of the sender
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0][ulm_pkg::NTAG_W-1:0] slot_tag,
    input logic [SLOT_W-1:0] fill_slot,
    input logic job_active,
    input logic [SLOT_W-1:0] job_slot,
    input logic [ulm_pkg::LEN_W-1:0] orbit_len,
    input logic [ulm_pkg::K_W-1:0] afterglow_k,
    input logic hold,  // recovery pending
    input logic reinit,
    input logic soft_reset,
    output logic fault,
    output logic timeout,
    output logic [ulm_pkg::NTAG_W-1:0] tag
);
  import ulm_pkg::*;

  localparam int PROGRESS_W = 24;
  localparam int FILL_SHIFT = 5;  // 32 cycles per crossing of the readout orbit, with margin
  localparam int FILL_MARGIN = 64;
  localparam int CORRECT_SHIFT = 5;  // one job, steps of up to 32 cycles
  localparam int CORRECT_MARGIN = 144;  // template reload, drain, divide and hand-over

  // GUARD STATE
  // The bounds, the progress counters and the held fault are triplicated and refreshed in every
  // cycle, because one flipped counter bit would raise a false timeout and drop the nibble.
  typedef struct packed {
    logic [NUM_REC_SLOTS-1:0][PROGRESS_W-1:0] progress;
    logic [NUM_REC_SLOTS-1:0]                 was_fill;
    logic [PROGRESS_W-1:0]                    fill_bound;
    logic [PROGRESS_W-1:0]                    correct_bound;
    logic                                     fault;
    logic                                     timeout;
    logic [NTAG_W-1:0]                        tag;
  } guard_t;

  localparam guard_t GUARD_RESET = '{
      progress: '0,
      was_fill: '0,
      fill_bound: '1,
      correct_bound: '1,
      fault: 1'b0,
      timeout: 1'b0,
      tag: '0
  };

  guard_t guard;
  guard_t guard_next;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   guard_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_tmr_reg #(
      .WIDTH($bits(guard_t)),
      .RESET(GUARD_RESET)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (guard_next),
      .q       (guard),
      .mismatch(guard_mismatch)
  );

  assign fault   = guard.fault;
  assign timeout = guard.timeout;
  assign tag     = guard.tag;

  // PROGRESS COUNTERS
  logic [NUM_REC_SLOTS-1:0] overdue;

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      overdue[s] = (is_fill[s] && (guard.progress[s] >= guard.fill_bound)) ||
          (is_correct[s] && (guard.progress[s] >= guard.correct_bound));
    end
  end

  // IMPOSSIBLE COMBINATIONS
  logic [NUM_REC_SLOTS-1:0] bad_slot;
  logic                     bad_pair;
  logic                     illegal;
  logic                     late;
  logic [       NTAG_W-1:0] fault_tag;

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      bad_slot[s] = (!is_legal[s] && !send_owned[s]) ||
          (is_fill[s] && (SLOT_W'(s) != fill_slot)) || (is_send[s] && !send_owned[s]);
    end
    bad_pair = ($countones(is_fill) > 1) || ($countones(is_send) > 1) ||
        (job_active && !is_correct[job_slot]);
    illegal = (bad_slot != '0) || bad_pair;
    late = overdue != '0;
    fault_tag = slot_tag[job_slot];
    for (int s = NUM_REC_SLOTS - 1; s >= 0; s--) begin
      if (bad_slot[s] || overdue[s]) fault_tag = slot_tag[s];
    end
  end

  // NEXT STATE
  // The fault is held until reinit.
  always_comb begin
    guard_next = guard;
    guard_next.fill_bound = (PROGRESS_W'(orbit_len) + PROGRESS_W'(FILL_MARGIN)) << FILL_SHIFT;
    guard_next.correct_bound = ((PROGRESS_W'(orbit_len) << 1) + PROGRESS_W'(afterglow_k) +
                                PROGRESS_W'(CORRECT_MARGIN)) << CORRECT_SHIFT;
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      guard_next.was_fill[s] = is_fill[s];
      if (!(is_fill[s] || is_correct[s]) || (guard.was_fill[s] != is_fill[s]) || reinit ||
          soft_reset) begin
        guard_next.progress[s] = '0;
      end else if (!hold && !guard.fault && !overdue[s]) begin
        guard_next.progress[s] = guard.progress[s] + 1'b1;
      end
    end
    if (reinit || soft_reset) begin
      guard_next.fault   = 1'b0;
      guard_next.timeout = 1'b0;
      guard_next.tag     = '0;
    end else if (!guard.fault && (illegal || late)) begin
      guard_next.fault   = 1'b1;
      guard_next.timeout = !illegal;
      guard_next.tag     = fault_tag;
    end
  end

endmodule
