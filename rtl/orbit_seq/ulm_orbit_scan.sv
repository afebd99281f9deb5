// Pending scan step, step number and step-uncertain flags of the orbit sequencer.
module ulm_orbit_scan
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scan_mode,
    input logic scan_step,
    input logic [SCAN_STEP_W-1:0] step_in,
    input logic flush,
    input logic run,
    input logic cross_end,
    input logic act_now,  // pending commands act at this crossing end
    input logic step_clear,  // run start or soft reset acts
    input logic nibble_open,  // a nibble opens at this crossing end
    output logic step_pend,
    output logic step_outside,  // a step acted at the last crossing end and opened no nibble
    output logic flush_event,  // flush in scan mode during this run crossing
    output ulm_scan_word_t open_word,
    output ulm_scan_word_t status
);

  typedef struct packed {
    logic              pend;
    logic [SCAN_STEP_W-1:0] pend_step;
    logic [SCAN_STEP_W-1:0] step;
    logic              uncertain;      // sticky, a frame was flushed since the last accepted step
    logic              nib_uncertain;  // step-uncertain bit of the running nibble
    logic              flush_seen;
    logic              outside;        // the step that acted opened no nibble
  } scan_t;

  scan_t scan_q;
  scan_t scan_d;
  logic  flush_now;
  logic  uncertain_next;

  assign flush_now = flush && scan_mode && run;
  assign uncertain_next = scan_mode && ((scan_q.uncertain && !scan_step) || flush);

  // NEXT STATE
  // A step that arrives in the cycle where pending commands act is kept for the next orbit start,
  // and a step pending when scan mode is switched off is dropped with the mode.
  always_comb begin
    scan_d           = scan_q;
    scan_d.uncertain = uncertain_next;

    if (scan_step && scan_mode) begin
      scan_d.pend      = 1'b1;
      scan_d.pend_step = step_in;
    end else if (!scan_mode || (cross_end && act_now)) begin
      scan_d.pend = 1'b0;
    end

    if (cross_end && act_now && scan_q.pend) scan_d.step = scan_q.pend_step;
    else if (cross_end && step_clear) scan_d.step = '0;

    // The run start clears the number of a step that opened no nibble, so the step is counted.
    scan_d.outside = cross_end && act_now && scan_q.pend && !nibble_open;

    if (cross_end && nibble_open) scan_d.nib_uncertain = uncertain_next;
    else if (flush_now) scan_d.nib_uncertain = 1'b1;

    if (cross_end) scan_d.flush_seen = 1'b0;
    else if (flush_now) scan_d.flush_seen = 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(scan_t))
  ) u_scan (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (scan_d),
      .q       (scan_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUTS
  assign step_pend    = scan_q.pend;
  assign step_outside = scan_q.outside;
  assign flush_event  = scan_q.flush_seen || flush_now;

  always_comb begin
    open_word           = '0;
    open_word.scan      = 1'b1;
    open_word.uncertain = uncertain_next;
    if (scan_q.pend) open_word.step = scan_q.pend_step;
    else if (!step_clear) open_word.step = scan_q.step;
  end

  assign status = '{
          scan: scan_mode,
          uncertain: run ? scan_q.nib_uncertain : scan_q.uncertain,
          zero: '0,
          step: scan_q.step
      };

endmodule
