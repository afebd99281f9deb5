// Request routing to the record slot RAMs and return of their read data.
module ulm_fmt_slot_access #(
    parameter int SLOT_W  = 1,
    parameter int OWNER_W = 2
) (
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_fill,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_correct,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] is_send,
    ulm_slot_if.server slot_mu,
    ulm_slot_if.server slot_ag,
    input logic send_rd_req,
    input logic [$clog2(ulm_pkg::NUM_SLOTS)-1:0] send_rd_addr,
    input logic [SLOT_W-1:0] send_slot,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0] ram_req,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0] ram_we,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0][$clog2(ulm_pkg::NUM_SLOTS)-1:0] ram_addr,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0][ulm_pkg::SLOT_DATA_W-1:0] ram_wdata,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0][OWNER_W-1:0] ram_owner,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0] flag_wr,  // untrusted flag goes with the write
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0] flag_from_mu,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] ram_rvalid,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0][ulm_pkg::SLOT_DATA_W-1:0] ram_rdata,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0][ulm_pkg::SLOT_CHECK_W-1:0] ram_rcheck,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] ram_rsbe,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] ram_rdbe,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] ram_rdiffers,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0][OWNER_W-1:0] ram_rowner,
    output logic send_rd_valid,
    output logic [ulm_pkg::SLOT_DATA_W-1:0] send_rd_data,
    output logic [ulm_pkg::SLOT_CHECK_W-1:0] send_rd_check,
    output logic send_rd_sbe,
    output logic send_rd_dbe,
    input logic ardo_valid,
    input logic [ulm_pkg::NTAG_W-1:0] ardo_tag,
    input logic sec_aux,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] held,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0][ulm_pkg::NTAG_W-1:0] slot_tag,
    input logic [SLOT_W-1:0] fill_slot,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0] aux_write,
    input logic brdo_valid,
    input logic [ulm_pkg::NTAG_W-1:0] brdo_tag,
    input logic sec_bkg,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0] bkg_write,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] aux_rvalid,
    input ulm_pkg::ulm_aux_word_t [ulm_pkg::NUM_REC_SLOTS-1:0] aux_rdata,
    output logic send_aux_valid,
    output ulm_pkg::ulm_aux_word_t send_aux_word
);
  import ulm_pkg::*;

  localparam int ADDR_W = $clog2(NUM_SLOTS);

  typedef enum logic [OWNER_W-1:0] {
    OWNER_MU,
    OWNER_AG,
    OWNER_SEND
  } owner_e;

  // SLOT RAM REQUESTS
  // Each slot has one owner by state, so the three clients never meet on one RAM.
  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      ram_req[s]   = 1'b0;
      ram_we[s]    = 1'b0;
      ram_addr[s]  = '0;
      ram_wdata[s] = '0;
      ram_owner[s] = OWNER_MU;
      if (is_fill[s]) begin
        ram_req[s]   = slot_mu.req && (slot_mu.slot == SLOT_W'(s));
        ram_we[s]    = slot_mu.we;
        ram_addr[s]  = slot_mu.addr[ADDR_W-1:0];
        ram_wdata[s] = slot_mu.wdata;
      end else if (is_correct[s]) begin
        ram_req[s]   = slot_ag.req && (slot_ag.slot == SLOT_W'(s));
        ram_we[s]    = slot_ag.we;
        ram_addr[s]  = slot_ag.addr[ADDR_W-1:0];
        ram_wdata[s] = slot_ag.wdata;
        ram_owner[s] = OWNER_AG;
      end else if (is_send[s]) begin
        ram_req[s]   = send_rd_req && (send_slot == SLOT_W'(s));
        ram_addr[s]  = send_rd_addr;
        ram_owner[s] = OWNER_SEND;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      flag_wr[s]      = ram_req[s] && ram_we[s];
      flag_from_mu[s] = ram_owner[s] == OWNER_MU;
    end
  end

  // READ RETURN
  always_comb begin
    slot_mu.rvalid = 1'b0;
    slot_mu.rdata  = '0;
    slot_mu.rsbe   = 1'b0;
    slot_mu.rdbe   = 1'b0;
    slot_ag.rvalid = 1'b0;
    slot_ag.rdata  = '0;
    slot_ag.rsbe   = 1'b0;
    slot_ag.rdbe   = 1'b0;
    send_rd_valid  = 1'b0;
    send_rd_data   = '0;
    send_rd_check  = '0;
    send_rd_sbe    = 1'b0;
    send_rd_dbe    = 1'b0;
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (ram_rvalid[s]) begin
        unique case (owner_e'(ram_rowner[s]))
          OWNER_MU: begin
            slot_mu.rvalid = 1'b1;
            slot_mu.rdata  = ram_rdata[s];
            slot_mu.rsbe   = ram_rsbe[s];
            slot_mu.rdbe   = ram_rdbe[s] || ram_rdiffers[s];
          end
          OWNER_AG: begin
            slot_ag.rvalid = 1'b1;
            slot_ag.rdata  = ram_rdata[s];
            slot_ag.rsbe   = ram_rsbe[s];
            slot_ag.rdbe   = ram_rdbe[s] || ram_rdiffers[s];
          end
          // The sender checks its words against the stored check bits instead.
          default: begin
            send_rd_valid = 1'b1;
            send_rd_data  = ram_rdata[s];
            send_rd_check = ram_rcheck[s];
            send_rd_sbe   = ram_rsbe[s];
            send_rd_dbe   = ram_rdbe[s];
          end
        endcase
      end
    end
  end

  // AUXILIARY WORD AND BACKGROUND SUM TARGET
  // The slot is chosen from the triplicated tags, held flags and claim pointer, so one flipped bit
  // drops the word at worst and never places it in the other slot. Two matching slots cannot occur
  // within the progress bounds, and the last claim wins if they did.
  logic [NUM_REC_SLOTS-1:0] aux_match;
  logic [NUM_REC_SLOTS-1:0] bkg_match;

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      aux_match[s] = ardo_valid && sec_aux && held[s] && (slot_tag[s] == ardo_tag) &&
          (is_fill[s] || is_correct[s]);
      bkg_match[s] = brdo_valid && sec_bkg && held[s] && (slot_tag[s] == brdo_tag) &&
          (is_fill[s] || is_correct[s]);
    end
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      aux_write[s] = aux_match[s] && ((fill_slot == SLOT_W'(s)) || !aux_match[fill_slot]);
      bkg_write[s] = bkg_match[s] && ((fill_slot == SLOT_W'(s)) || !bkg_match[fill_slot]);
    end
  end

  // AUXILIARY READ RETURN
  always_comb begin
    send_aux_valid = 1'b0;
    send_aux_word  = '0;
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (aux_rvalid[s]) begin
        send_aux_valid = 1'b1;
        send_aux_word  = aux_rdata[s];
      end
    end
  end

endmodule
