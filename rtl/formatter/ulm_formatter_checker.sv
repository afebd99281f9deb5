// Bound checks of the formatter's stream stability, slot ownership, job start and claim order.
module ulm_formatter_checker #(
    parameter int NUM_SLOTS = 2,
    parameter int SLOT_W = 1,
    parameter int NTAG_W = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready,
    input logic                      m_axis_tlast,
    input logic [         31:0]      m_axis_tdata,
    input logic [NUM_SLOTS-1:0][3:0] slot_state,
    input logic                      mu_req,
    input logic [   SLOT_W-1:0]      mu_slot,
    input logic                      ag_req,
    input logic [   SLOT_W-1:0]      ag_slot,
    input logic                      send_req,
    input logic                      aux_read,
    input logic [NUM_SLOTS-1:0]      aux_write,
    input logic [NUM_SLOTS-1:0]      bkg_write,
    input logic [   SLOT_W-1:0]      send_slot,
    input logic                      job_start,
    input logic [          3:0]      word_events,    // slot error, integral, bitmap and sum parity
    input logic                      fault,
    input logic                      reinit,
    input logic                      soft_reset,
    input logic                      xing,
    input logic                      xing_restart,
    input logic                      xing_discard,
    input logic [   NTAG_W-1:0]      xing_tag,
    input logic                      claim,
    input logic                      ardo_valid,
    input logic [   NTAG_W-1:0]      ardo_tag,
    input logic                      brdo_valid,
    input logic [   NTAG_W-1:0]      brdo_tag
);

  // slot state encoding of the design
  localparam logic [3:0] FREE = 4'b0000;
  localparam logic [3:0] FILL = 4'b0011;
  localparam logic [3:0] CORRECT = 4'b0101;
  localparam logic [3:0] READY = 4'b0110;
  localparam logic [3:0] SEND = 4'b1001;

  function automatic logic legal(input logic [3:0] code);
    return (code == FREE) || (code == FILL) || (code == CORRECT) || (code == READY) ||
        (code == SEND);
  endfunction

  // CYCLES SINCE RESET
  logic [1:0] since_reset;

  ulm_reset_age #(.LIMIT(3)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // STREAM STABILITY
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("TVALID dropped before TREADY");

  a_tdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> ($stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  )))
  else $error("TDATA or TLAST changed before TREADY");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid)
  else $error("TVALID high after reset");

  // SLOT OWNERSHIP
  a_mu_owns :
  assert property (@(posedge clk) disable iff (!rst_n) mu_req |-> (slot_state[mu_slot] == FILL))
  else $error("mu accessed slot %0d in state %0d", mu_slot, slot_state[mu_slot]);

  a_ag_owns :
  assert property (@(posedge clk) disable iff (!rst_n) ag_req |-> (slot_state[ag_slot] == CORRECT))
  else $error("afterglow accessed slot %0d in state %0d", ag_slot, slot_state[ag_slot]);

  a_send_owns :
  assert property (@(posedge clk) disable iff (!rst_n) send_req |-> (slot_state[send_slot] == SEND))
  else $error("sender read slot %0d in state %0d", send_slot, slot_state[send_slot]);

  a_aux_read_owns :
  assert property (@(posedge clk) disable iff (!rst_n) aux_read |-> (slot_state[send_slot] == SEND))
  else $error("sender read auxiliary RAM %0d in state %0d", send_slot, slot_state[send_slot]);

  a_aux_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aux_write))
  else $error("auxiliary word written into both slots");

  a_bkg_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bkg_write))
  else $error("background sum written into both slots");

  a_no_shared_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(mu_req && ag_req && (mu_slot == ag_slot)))
  else $error("two clients on slot %0d", mu_slot);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_aux_write_owns :
    assert property (@(posedge clk) disable iff (!rst_n)
        aux_write[s] |-> ((slot_state[s] == FILL) || (slot_state[s] == CORRECT)))
    else $error("auxiliary word written into slot %0d in state %0d", s, slot_state[s]);

    a_bkg_write_owns :
    assert property (@(posedge clk) disable iff (!rst_n)
        bkg_write[s] |-> ((slot_state[s] == FILL) || (slot_state[s] == CORRECT)))
    else $error("background sum taken for slot %0d in state %0d", s, slot_state[s]);

    // An illegal code is the design's own detection, checked by the fault tests.
    a_legal_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        since_reset >= 1 && ((slot_state[s] != $past(
        slot_state[s]
    )) && legal(
        slot_state[s]
    ) && legal(
        $past(slot_state[s])
    )) |-> (((slot_state[s] == FREE) && ($past(
        slot_state[s]
    ) != FREE)) || (($past(
        slot_state[s]
    ) == FREE) && (slot_state[s] == FILL)) || (($past(
        slot_state[s]
    ) == FILL) && (slot_state[s] == CORRECT)) || (($past(
        slot_state[s]
    ) == CORRECT) && (slot_state[s] == READY)) || (($past(
        slot_state[s]
    ) == READY) && (slot_state[s] == SEND))))
    else $error("slot %0d stepped from %0d to %0d", s, $past(slot_state[s]), slot_state[s]);

    for (genvar t = s + 1; t < NUM_SLOTS; t++) begin : g_pair
      a_one_sender :
      assert property (@(posedge clk) disable iff (!rst_n)
          !((slot_state[s] == SEND) && (slot_state[t] == SEND)))
      else $error("slots %0d and %0d both in SEND", s, t);
    end
  end

  // RECOVERY
  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fault && !reinit && !soft_reset |=> fault)
  else $error("processing fault dropped before reinit");

  a_fault_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) reinit |=> !fault)
  else $error("processing fault held after reinit");

  a_no_job_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n) fault |=> !job_start)
  else $error("job started while a processing fault is held");

  // EVENTS
  a_one_word_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_events))
  else $error("two word events of the record in one cycle");

  // CLAIM BEFORE AUXILIARY WORDS AND BACKGROUND SUMS
  // The first crossing of a restart orbit opens the readout of the nibble before it, whose claim
  // follows within the crossing. The claim cycle itself still counts as pending.
  logic              restart_q;
  logic              claim_pending;
  logic [NTAG_W-1:0] pending_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      restart_q     <= 1'b0;
      claim_pending <= 1'b0;
      pending_tag   <= '0;
    end else begin
      if (xing) restart_q <= xing_restart;
      if (claim) begin
        claim_pending <= 1'b0;
      end else if (xing && xing_restart && !xing_discard && !restart_q) begin
        claim_pending <= 1'b1;
        pending_tag   <= xing_tag - 1'b1;
      end else if (xing && !xing_restart) begin
        claim_pending <= 1'b0;
      end
    end
  end

  a_claim_before_aux :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ardo_valid && claim_pending && (ardo_tag == pending_tag)))
  else $error("auxiliary word of tag %0d before the claim of its nibble", ardo_tag);

  a_claim_before_bkg :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(brdo_valid && claim_pending && (brdo_tag == pending_tag)))
  else $error("background sum of tag %0d before the claim of its nibble", brdo_tag);

  // AFTERGLOW JOB
  a_job_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start)
  else $error("job start longer than one cycle");

endmodule
