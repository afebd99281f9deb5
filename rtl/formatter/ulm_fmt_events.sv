// Next detection event of the formatter towards the error manager.
module ulm_fmt_events #(
    parameter int SLOT_W = 1
) (
    input logic slot_sbe,
    input logic slot_dbe,
    input logic [ulm_pkg::BUNCH_W-1:0] slot_bunch,
    input logic integral_fetch,
    input logic integral_bad,
    input logic integral_event,  // held check result of the word arriving now
    input logic [5:0] integral_idx,
    input logic untrusted_fetch,
    input logic untrusted_bad,
    input logic untrusted_event,
    input logic [ulm_pkg::BUNCH_W-6:0] untrusted_idx,
    input logic bkg_fetch,
    input logic bkg_bad,
    input logic bkg_event,
    input logic [ulm_fmt_pkg::GROUP_W-1:0] bkg_idx,
    input logic header_flag,
    input logic word_fail,
    input logic send_fault,
    input logic sender_fault,
    input logic sender_fault_parity,
    input logic send_running,  // SEND_RUN with the send slot in SEND
    input logic [ulm_pkg::NTAG_W-1:0] send_tag,
    input logic [SLOT_W-1:0] send_slot,
    input ulm_fmt_pkg::event_state_t event_state,
    output ulm_fmt_pkg::event_state_t event_next
);
  import ulm_pkg::*;
  import ulm_fmt_pkg::*;

  // EV_PARITY fields of this unit
  localparam logic [3:0] FIELD_HEADER = 4'd1;
  localparam logic [3:0] FIELD_INTEGRAL = 4'd2;
  localparam logic [3:0] FIELD_UNTRUSTED = 4'd3;
  localparam logic [3:0] FIELD_SENDER = 4'd4;
  localparam logic [3:0] FIELD_WORD = 4'd5;
  localparam logic [3:0] FIELD_BKG = 4'd6;

  // Slot word errors and parity failures of fetched words leave at the arrive stage of their word,
  // so at most one of them is raised per cycle. The fetched word's check result is held one cycle
  // for this. The rarer header and sender events wait in pending flags. Processing faults go to the
  // error manager through rcv.
  always_comb begin
    event_next                     = event_state;
    event_next.integral_event      = integral_fetch && integral_bad;
    event_next.untrusted_event     = untrusted_fetch && untrusted_bad;
    event_next.bkg_event           = bkg_fetch && bkg_bad;
    event_next.integral_event_idx  = integral_idx;
    event_next.untrusted_event_idx = untrusted_idx;
    event_next.bkg_event_idx       = bkg_idx;
    event_next.header_flag_q       = header_flag;
    event_next.sender_fault_q      = send_fault || sender_fault;
    if (header_flag && !event_state.header_flag_q) event_next.header_pending = 1'b1;
    if (word_fail) event_next.word_pending = 1'b1;
    if ((send_fault || sender_fault) && !event_state.sender_fault_q) begin
      event_next.sender_pending = 1'b1;
      event_next.sender_pending_parity = sender_fault_parity && send_running;
    end

    event_next.valid  = 1'b0;
    event_next.code   = EV_NONE;
    event_next.tag    = '0;
    event_next.source = '0;
    event_next.index  = '0;
    if (slot_sbe || slot_dbe) begin
      event_next.valid = 1'b1;
      event_next.code = slot_dbe ? EV_SLOT_DBE : EV_SLOT_SBE;
      event_next.tag = send_tag;
      event_next.source = 8'd0;
      event_next.index = slot_bunch;
    end else if (integral_event) begin
      event_next.valid = 1'b1;
      event_next.code = EV_PARITY;
      event_next.tag = send_tag;
      event_next.source = {UNIT_FMT, FIELD_INTEGRAL};
      event_next.index = BUNCH_W'(event_state.integral_event_idx);
    end else if (untrusted_event) begin
      event_next.valid = 1'b1;
      event_next.code = EV_PARITY;
      event_next.tag = send_tag;
      event_next.source = {UNIT_FMT, FIELD_UNTRUSTED};
      event_next.index = BUNCH_W'(event_state.untrusted_event_idx);
    end else if (bkg_event) begin
      event_next.valid = 1'b1;
      event_next.code = EV_PARITY;
      event_next.tag = send_tag;
      event_next.source = {UNIT_FMT, FIELD_BKG};
      event_next.index = BUNCH_W'(event_state.bkg_event_idx);
    end else if (event_state.header_pending) begin
      event_next.header_pending = 1'b0;
      event_next.valid = 1'b1;
      event_next.code = EV_PARITY;
      event_next.tag = send_tag;
      event_next.source = {UNIT_FMT, FIELD_HEADER};
      event_next.index = BUNCH_W'(send_slot);
    end else if (event_state.word_pending) begin
      event_next.word_pending = 1'b0;
      event_next.valid = 1'b1;
      event_next.code = EV_PARITY;
      event_next.tag = send_tag;
      event_next.source = {UNIT_FMT, FIELD_WORD};
      event_next.index = BUNCH_W'(send_slot);
    end else if (event_state.sender_pending) begin
      event_next.sender_pending = 1'b0;
      event_next.valid = 1'b1;
      if (event_state.sender_pending_parity) begin
        event_next.code = EV_PARITY;
        event_next.tag = send_tag;
        event_next.source = {UNIT_FMT, FIELD_SENDER};
        event_next.index = BUNCH_W'(send_slot);
      end else begin
        event_next.code = EV_ILLEGAL;
        event_next.tag = send_tag;
        event_next.source = 8'd0;
        event_next.index = BUNCH_W'(UNIT_FMT);
      end
    end
  end

endmodule
