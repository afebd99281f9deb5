// Next state of the formatter's slot pointers, job hand-off and send control.
module ulm_fmt_schedule (
    input ulm_fmt_pkg::control_t control,
    input logic [ulm_fmt_pkg::SLOT_W+ulm_pkg::NTAG_W:0] job_request,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] slot_free,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_fill,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_correct,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_ready,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_send,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] send_owned,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] drop,
    input logic [ulm_fmt_pkg::SLOT_W-1:0] oldest,
    input ulm_fmt_pkg::send_state_e send_state,
    input logic soft_reset,
    input logic reinit,
    input logic claim_ok,
    input logic [ulm_fmt_pkg::SLOT_W-1:0] free_slot,
    input logic [ulm_pkg::NTAG_W-1:0] claim_tag,
    input logic job_busy,
    input logic job_done,
    input logic proc_fault,
    input logic map_ack,
    input logic sender_fault,
    input logic sender_busy,
    input logic sender_done,
    input logic sent_whole,
    output ulm_fmt_pkg::control_t control_next,
    output logic [ulm_fmt_pkg::SLOT_W+ulm_pkg::NTAG_W:0] job_request_next,
    output ulm_fmt_pkg::send_state_e send_state_next,
    output logic sender_start_next,
    output logic map_request,
    output logic [ulm_pkg::NUM_MAPS-1:0] map_held,
    output logic send_fault,
    output logic send_abort,
    output logic cut_skip
);
  import ulm_pkg::*;
  import ulm_fmt_pkg::*;

  logic [SLOT_W-1:0] send_slot;

  assign send_slot = control.send_slot;

  // JOB HAND-OFF
  logic              job_waiting;
  logic [SLOT_W-1:0] job_next;
  logic              job_launch;

  always_comb begin
    job_waiting = 1'b0;
    job_next    = oldest;
    if (is_correct[oldest]) begin
      job_waiting = 1'b1;
    end else if (is_correct[~oldest]) begin
      job_waiting = 1'b1;
      job_next    = ~oldest;
    end
  end

  // A job still starts while another unit's recovery is pending, because a correction ends long
  // before the next nibble boundary and its nibble is then saved. A held fault of the formatter
  // itself stops it.
  assign job_launch = !soft_reset && !reinit && !control.job_active && job_waiting && !job_busy &&
      !proc_fault;

  always_comb begin
    job_request_next    = job_request;
    job_request_next[0] = job_launch;
    if (job_launch) job_request_next[SLOT_W+NTAG_W:1] = {job_next, control.tag[job_next]};
  end

  // SEND CONTROL
  logic cut_free;

  // A sender fault, an illegal send state or a send slot in the wrong state cut the record.
  assign send_fault = ((send_state != SEND_IDLE) && (send_state != SEND_MAP) &&
                       (send_state != SEND_RUN) && (send_state != SEND_CUT)) ||
      ((send_state == SEND_MAP) && !is_ready[send_slot]) ||
      ((send_state == SEND_RUN) && (!is_send[send_slot] || sender_fault));
  assign send_abort = send_fault || (send_state == SEND_CUT);
  assign cut_free = (send_state == SEND_CUT) && !sender_busy;
  assign cut_skip = cut_free && !sent_whole && !(is_fill[send_slot] || is_correct[send_slot] ||
                                                 slot_free[send_slot]);

  assign map_request = !send_fault && (send_state == SEND_IDLE) && !soft_reset && is_ready[oldest];

  always_comb begin
    send_state_next   = send_state;
    sender_start_next = 1'b0;
    if (send_fault) begin
      send_state_next = SEND_CUT;
    end else begin
      unique case (send_state)
        SEND_IDLE: begin
          if (map_request) send_state_next = SEND_MAP;
        end
        SEND_MAP: begin
          if (soft_reset) begin
            send_state_next = SEND_IDLE;
          end else if (map_ack) begin
            send_state_next   = SEND_RUN;
            sender_start_next = 1'b1;
          end
        end
        SEND_RUN: begin
          if (sender_done) send_state_next = SEND_IDLE;
        end
        default: begin
          if (!sender_busy) send_state_next = SEND_IDLE;
        end
      endcase
    end
  end

  // HELD MAPS
  // A tag is held while a slot holds its nibble and the sender has not yet asked for the map. Both
  // come from triplicated state, because a lost flag would let a nibble start reopen a tag whose
  // map a record still needs.
  always_comb begin
    map_held = '0;
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (control.held[s] && !send_owned[s]) map_held[control.tag[s]] = 1'b1;
    end
  end

  // CONTROL UPDATE
  always_comb begin
    control_next = control;
    if (claim_ok) begin
      control_next.tag[free_slot] = claim_tag;
      control_next.fill_slot = free_slot;
      control_next.first_slot = slot_free[~free_slot] ? free_slot : ~free_slot;
    end
    if (job_launch) begin
      control_next.job_active = 1'b1;
      control_next.job_slot   = job_next;
    end else if (soft_reset || reinit || job_done) begin
      control_next.job_active = 1'b0;
    end
    if (map_request) control_next.send_slot = oldest;
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (soft_reset) begin
        if (!is_send[s] || sender_done) control_next.held[s] = 1'b0;
      end else if (claim_ok && (free_slot == SLOT_W'(s))) begin
        control_next.held[s] = 1'b1;
      end else if ((reinit && drop[s]) || ((send_slot == SLOT_W'(s)) && (cut_free ||
                   ((send_state == SEND_RUN) && sender_done && !send_fault)))) begin
        control_next.held[s] = 1'b0;
      end
    end
  end

endmodule
