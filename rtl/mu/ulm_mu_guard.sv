// Progress bound and fault state of the mu unit, both triplicated.
module ulm_mu_guard
  import ulm_pkg::*;
#(
    parameter int MARGIN = 32  // crossings allowed beyond the orbit length
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             xing,
    input  logic [LEN_W-1:0] orbit_len,
    input  logic             busy,
    input  logic             illegal,
    input  logic             reinit,
    output logic             overdue,    // bound passed in this cycle
    output logic             fault,
    output logic             timeout
);

  localparam int COUNT_W = LEN_W + 1;

  // PROGRESS COUNTER
  // Kept in three copies, because a flip that raised the count would drop a healthy nibble.
  logic [COUNT_W-1:0] crossings;
  logic [COUNT_W-1:0] crossings_next;
  logic [COUNT_W-1:0] bound;

  always_comb begin
    crossings_next = crossings;
    if (!busy || reinit) crossings_next = '0;
    else if (xing && crossings != '1) crossings_next = crossings + COUNT_W'(1);
  end

  // A disagreeing copy is repaired by the refresh and raises nothing.
  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_crossings (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (crossings_next),
      .q       (crossings),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign bound   = COUNT_W'(orbit_len) + COUNT_W'(MARGIN);
  assign overdue = busy && (crossings > bound);

  // FAULT STATE
  // An illegal state found in the same cycle as the bound wins.
  typedef struct packed {
    logic fault;
    logic timeout;
  } fault_t;

  fault_t state;
  fault_t state_next;

  always_comb begin
    state_next = state;
    if (reinit) state_next = '0;
    else if (!state.fault && (illegal || overdue)) state_next = '{fault: 1'b1, timeout: !illegal};
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(fault_t))
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (state_next),
      .q       (state),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fault   = state.fault;
  assign timeout = state.timeout;

endmodule
