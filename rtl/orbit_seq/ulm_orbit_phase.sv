// Triplicated twelve-phase counter locked to the bunch strobe, with strobe check and relock.
module ulm_orbit_phase
  import ulm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               bx_strobe,
    output logic [PHASE_W-1:0] phase,
    output logic               locked,
    output logic               xing,
    output logic               cross_end,    // last cycle of a crossing
    output logic               strobe_first  // first mismatch of a relock episode
);

  localparam int LAST_LATE = 6;  // phases 1..6 are late, 7..11 early, when the balance is open
  localparam int BALANCE_W = 4;
  localparam logic signed [BALANCE_W-1:0] BALANCE_MAX = {1'b0, {(BALANCE_W - 1) {1'b1}}};
  localparam logic signed [BALANCE_W-1:0] BALANCE_MIN = {1'b1, {(BALANCE_W - 1) {1'b0}}};
  localparam logic signed [BALANCE_W-1:0] BALANCE_ZERO = '0;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(NUM_PHASES - 1);
  localparam logic [PHASE_W-1:0] SKIP_PHASE = PHASE_W'(NUM_PHASES - 2);

  typedef struct packed {
    logic locked;
    logic [PHASE_W-1:0] phase;
    logic [PHASE_W-1:0] hold_left;  // extra cycles of phase 11 in this crossing
    logic [PHASE_W-1:0] skip_left;  // crossings that still skip phase 11
  } phase_t;

  localparam int STATE_W = $bits(phase_t);

  phase_t state_q;
  phase_t state_d;
  logic [STATE_W-1:0] state_copy[3];

  // TRIPLICATED STATE
  for (genvar i = 0; i < 3; i++) begin : g_copy
    ulm_tmr_copy #(
        .WIDTH(STATE_W)
    ) u_copy (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (state_d),
        .q    (state_copy[i])
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Copy disagreement is outvoted and rewritten here, nothing else is done with it.
  ulm_vote3 #(
      .WIDTH(STATE_W)
  ) u_vote (
      .a       (state_copy[0]),
      .b       (state_copy[1]),
      .c       (state_copy[2]),
      .y       (state_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STROBE CHECK
  typedef struct packed {
    logic                        episode;
    logic                        cand_valid;
    logic [PHASE_W-1:0]          cand_phase;
    logic signed [BALANCE_W-1:0] balance;  // strobes minus crossings since alignment, saturating
  } relock_t;

  relock_t                     relock_q;
  relock_t                     relock_d;
  logic                        relocking;
  logic                        mismatch;
  logic                        aligned;
  logic                        relock_now;
  logic                        relock_late;
  logic signed [BALANCE_W-1:0] balance;
  logic signed [BALANCE_W-1:0] balance_now;

  assign relocking = (state_q.hold_left != '0) || (state_q.skip_left != '0);
  assign xing = state_q.locked && (state_q.phase == '0);
  assign aligned = xing && bx_strobe;
  assign mismatch = state_q.locked && !relocking &&
      ((bx_strobe && state_q.phase != '0) || (xing && !bx_strobe));
  assign strobe_first = mismatch && !relock_q.episode;
  assign relock_now = mismatch && bx_strobe && relock_q.cand_valid &&
      (relock_q.cand_phase == state_q.phase);
  assign balance = relock_q.balance;

  // A strobe shifted later by more than half a crossing shows the phase of an early one. Holding
  // leaves the balance as it is and skipping adds one crossing, so the balance picks the direction
  // that keeps one crossing per strobe period. The balance falls below zero when strobes are
  // missing, and every strobe has then had its crossing as well. The phase decides only when the
  // balance leaves both directions open.
  assign balance_now = (balance == BALANCE_MAX) ? balance : balance + 1'b1;
  always_comb begin
    if (balance_now <= BALANCE_ZERO) relock_late = 1'b1;
    else if (balance_now == BALANCE_W'(1)) relock_late = 1'b0;
    else relock_late = state_q.phase <= PHASE_W'(LAST_LATE);
  end

  always_comb begin
    relock_d = relock_q;
    if (aligned && !relocking) relock_d.balance = '0;
    else if (bx_strobe && state_q.locked && !xing && balance != BALANCE_MAX)
      relock_d.balance = balance + 1'b1;
    else if (xing && !bx_strobe && balance != BALANCE_MIN) relock_d.balance = balance - 1'b1;

    if (mismatch) relock_d.episode = 1'b1;
    else if (aligned && !relocking) relock_d.episode = 1'b0;

    if (relock_now || aligned) begin
      relock_d.cand_valid = 1'b0;
    end else if (mismatch && bx_strobe) begin
      relock_d.cand_valid = 1'b1;
      relock_d.cand_phase = state_q.phase;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(relock_t))
  ) u_relock (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (relock_d),
      .q       (relock_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PHASE ADVANCE
  always_comb begin
    state_d = state_q;
    if (!state_q.locked) begin
      if (bx_strobe) begin
        state_d.locked = 1'b1;
        state_d.phase  = PHASE_W'(1);
      end
    end else if (state_q.phase == LAST_PHASE && state_q.hold_left != '0) begin
      state_d.hold_left = state_q.hold_left - 1'b1;
    end else if (state_q.phase == LAST_PHASE) begin
      state_d.phase = '0;
    end else if (state_q.phase == SKIP_PHASE && state_q.skip_left != '0) begin
      state_d.phase     = '0;
      state_d.skip_left = state_q.skip_left - 1'b1;
    end else begin
      state_d.phase = state_q.phase + 1'b1;
    end

    // A late relock found in phase 11 stays there, its own cycle counting as the first held one.
    if (relock_now && relock_late) begin
      if (state_q.phase == LAST_PHASE) begin
        state_d.phase     = LAST_PHASE;
        state_d.hold_left = state_q.phase - 1'b1;
      end else begin
        state_d.hold_left = state_q.phase;
      end
    end else if (relock_now) begin
      state_d.skip_left = PHASE_W'(NUM_PHASES) - state_q.phase;
    end
  end

  assign phase     = state_q.phase;
  assign locked    = state_q.locked;
  assign cross_end = state_q.locked && state_d.phase == '0;

endmodule
