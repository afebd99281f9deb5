// Event queue taking several sources per cycle and sending one event per cycle.
module ulm_mu_events
  import ulm_pkg::*;
#(
    parameter int SOURCES = 3,
    parameter int DEPTH   = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [SOURCES-1:0] in_valid,
    input ulm_event_t in_event[SOURCES],
    output logic empty,
    output logic [$clog2(DEPTH+1)-1:0] level,
    output logic error,  // pointer, level or sent entry failed parity
    ulm_err_if.src err
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  ulm_event_t store[DEPTH];
  logic [DEPTH-1:0] store_parity;
  logic control_error;
  logic entry_error;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [LEVEL_W-1:0] pushes;
  logic pop;

  always_comb begin
    pushes = '0;
    for (int s = 0; s < SOURCES; s++) pushes = pushes + LEVEL_W'(in_valid[s]);
  end

  assign empty = (level == '0);
  assign pop   = !empty;

  // POINTERS
  typedef struct packed {
    logic [PTR_W-1:0]   write_ptr;
    logic [PTR_W-1:0]   read_ptr;
    logic [LEVEL_W-1:0] level;
  } control_t;

  control_t control;
  control_t control_next;

  always_comb begin
    control_next.write_ptr = control.write_ptr + PTR_W'(pushes);
    control_next.read_ptr  = control.read_ptr + PTR_W'(pop);
    control_next.level     = control.level + pushes - LEVEL_W'(pop);
  end

  ulm_mu_parity_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(flush),
      .d    (control_next),
      .q    (control),
      .error(control_error)
  );

  assign write_ptr = control.write_ptr;
  assign read_ptr  = control.read_ptr;
  assign level     = control.level;

  // STORAGE
  always_ff @(posedge clk) begin
    logic [PTR_W-1:0] slot;
    slot = write_ptr;
    for (int s = 0; s < SOURCES; s++) begin
      if (in_valid[s]) begin
        store[slot] <= in_event[s];
        store_parity[slot] <= ^in_event[s];
        slot = slot + PTR_W'(1);
      end
    end
  end

  // ENTRY CHECK
  // An entry that fails parity is still sent, and the error faults the unit.
  assign entry_error = pop && ^{store[read_ptr], store_parity[read_ptr]};
  assign error = control_error || entry_error;

  // OUTPUT
  // The error manager keeps no check bit for the event, so the output register is triplicated.
  typedef struct packed {
    logic valid;
    ulm_event_t ev;
  } output_t;

  output_t out;
  output_t out_next;
  // An outvoted copy is rewritten in the next cycle and needs no event.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    out_next.valid = pop && !flush;
    out_next.ev = pop ? store[read_ptr] : out.ev;
  end

  ulm_tmr_reg #(
      .WIDTH($bits(output_t))
  ) u_output (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (out_next),
      .q       (out),
      .mismatch(out_mismatch)
  );

  assign err.valid = out.valid;
  assign err.ev = out.ev;

  // PARAMETER CHECK
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("event queue depth must be a power of two");
  end

endmodule
