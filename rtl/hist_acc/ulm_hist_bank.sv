// One histogram bank with the words of an even and an odd port.
module ulm_hist_bank
  import ulm_pkg::*;
#(
    parameter int READ_PHASE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [PHASE_W-1:0] phase,
    input logic xing_valid,  // run crossing held
    input logic xing_restart,
    input logic xing_discard,
    input logic [NTAG_W-1:0] xing_tag,
    input logic [BUNCH_W-1:0] xing_bunch,
    input logic [PORTS_PER_BANK-1:0][GROUPS_PER_PORT-1:0] zero,
    input logic [PORTS_PER_BANK-1:0][GROUPS_PER_PORT-1:0][HITCNT_W-1:0] hits,
    output logic word_readout,  // decoded word for the mu unit
    output logic word_port,
    output logic [BUNCH_W-1:0] word_bunch,
    output ulm_hdata_t word_data,
    output ulm_ecc_e word_ecc,
    output logic word_event,
    output ulm_ev_e word_event_code,
    output logic [NTAG_W-1:0] word_event_tag,
    output logic busy,
    input ulm_bist_t bist,
    output logic bist_fail
);

  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int ADDR_W = SLOT_AW + 1;
  localparam int BANK_WORDS = PORTS_PER_BANK * NUM_SLOTS;
  localparam logic [HS_W-1:0] HS_MAX = '1;

  // READ ISSUE
  logic              issue;
  logic              issue_port;
  logic              read_ce;
  logic [ADDR_W-1:0] read_addr;

  assign issue_port = (phase == PHASE_W'(READ_PHASE + 1));
  assign issue = xing_valid && ((phase == PHASE_W'(READ_PHASE)) || issue_port);
  assign read_ce = issue && !xing_discard;
  assign read_addr = {xing_bunch[SLOT_AW-1:0], issue_port};

  // STAGE 1: RAM READ
  logic                                     s1_valid;
  logic                                     s1_port;
  logic                                     s1_restart;
  logic                                     s1_discard;
  logic [         NTAG_W-1:0]               s1_tag;
  logic [        BUNCH_W-1:0]               s1_bunch;
  logic [GROUPS_PER_PORT-1:0]               s1_zero;
  logic [GROUPS_PER_PORT-1:0][HITCNT_W-1:0] s1_hits;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_port    <= issue_port;
      s1_restart <= xing_restart || xing_discard;
      s1_discard <= xing_discard;
      s1_tag     <= xing_tag;
      s1_bunch   <= xing_bunch;
      s1_zero    <= zero[issue_port];
      s1_hits    <= hits[issue_port];
    end
  end

  // DECODE
  logic       [HWORD_W-1:0] read_word;
  logic       [HDATA_W-1:0] dec_data;
  ulm_hdata_t               dec_groups;
  logic                     dec_sbe;
  logic                     dec_dbe;
  logic                     dec_poison;
  ulm_ecc_e                 dec_ecc;
  logic                     s1_readout;
  logic                     s1_normal;

  ulm_secded_dec #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_dec (
      .data    (read_word[HDATA_W-1:0]),
      .check   (read_word[HWORD_W-1:HDATA_W]),
      .data_out(dec_data),
      .sbe     (dec_sbe),
      .dbe     (dec_dbe)
  );

  assign dec_groups = dec_data;
  assign s1_readout = s1_valid && s1_restart && !s1_discard;
  assign s1_normal  = s1_valid && !s1_restart;

  always_comb begin
    dec_poison = 1'b0;
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      if (dec_groups[j].zc == ZC_POISON) dec_poison = 1'b1;
    end
  end

  always_comb begin
    if (dec_dbe) dec_ecc = ECC_UNCORR;
    else if (dec_poison) dec_ecc = ECC_POISON;
    else if (dec_sbe) dec_ecc = ECC_CORR;
    else dec_ecc = ECC_OK;
  end

  // STAGE 2: DECODED WORD
  logic                                     s2_valid;
  logic                                     s2_port;
  logic                                     s2_restart;
  logic                                     s2_dbe;
  logic [        BUNCH_W-1:0]               s2_bunch;
  logic [GROUPS_PER_PORT-1:0]               s2_zero;
  logic [GROUPS_PER_PORT-1:0][HITCNT_W-1:0] s2_hits;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid     <= 1'b0;
      word_readout <= 1'b0;
      word_event   <= 1'b0;
    end else begin
      s2_valid     <= s1_valid;
      word_readout <= s1_readout;
      word_event   <= (s1_readout && (dec_ecc != ECC_OK)) || (s1_normal && (dec_sbe || dec_dbe));
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_port    <= s1_port;
      s2_restart <= s1_restart;
      s2_dbe     <= s1_normal && dec_dbe;
      s2_bunch   <= s1_bunch;
      s2_zero    <= s1_zero;
      s2_hits    <= s1_hits;
      word_data  <= dec_groups;
      word_ecc   <= dec_ecc;
      if (s1_restart) begin
        word_event_code <= (dec_ecc == ECC_CORR) ? EV_HIST_SBE : EV_HIST_DBE;
        word_event_tag  <= prev_tag(s1_tag);
      end else begin
        word_event_code <= dec_dbe ? EV_HIST_POISON : EV_HIST_SBE;
        word_event_tag  <= s1_tag;
      end
    end
  end

  assign word_port  = s2_port;
  assign word_bunch = s2_bunch;

  // ADD
  // A double-bit error in a normal crossing writes poison, every zero count at
  // 8191 and the hit sums at their maximum. The saturating add keeps it there.
  ulm_hdata_t sum_groups;

  always_comb begin
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      logic [ZC_W:0] zc_sum;
      logic [HS_W:0] hs_sum;

      zc_sum = {1'b0, word_data[j].zc} + (ZC_W + 1)'(s2_zero[j]);
      hs_sum = {1'b0, word_data[j].hs} + (HS_W + 1)'(s2_hits[j]);
      if (s2_restart) begin
        sum_groups[j].zc = ZC_W'(s2_zero[j]);
        sum_groups[j].hs = HS_W'(s2_hits[j]);
      end else if (s2_dbe) begin
        sum_groups[j].zc = ZC_POISON;
        sum_groups[j].hs = HS_MAX;
      end else begin
        sum_groups[j].zc = zc_sum[ZC_W] ? ZC_POISON : zc_sum[ZC_W-1:0];
        sum_groups[j].hs = hs_sum[HS_W] ? HS_MAX : hs_sum[HS_W-1:0];
      end
    end
  end

  // ENCODE
  // The check bits are registered with the sum, because the write cycle
  // already spends most of the period on the self-test mux and the write data
  // fanout to every macro row.
  logic [HCHECK_W-1:0] sum_check;

  ulm_secded_enc #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_enc (
      .data (sum_groups),
      .check(sum_check)
  );

  // STAGE 3: WRITE-BACK
  logic                      s3_valid;
  logic       [  ADDR_W-1:0] s3_addr;
  ulm_hdata_t                s3_data;
  logic       [HCHECK_W-1:0] s3_check;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_addr  <= {s2_bunch[SLOT_AW-1:0], s2_port};
      s3_data  <= sum_groups;
      s3_check <= sum_check;
    end
  end

  // BANK RAM
  logic              ram_ce;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_ce   = read_ce || s3_valid;
  assign ram_addr = s3_valid ? s3_addr : read_addr;

  ulm_sram_sp #(
      .WORDS(BANK_WORDS),
      .BITS (HWORD_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (ram_ce),
      .we       (s3_valid),
      .addr     (ram_addr),
      .wdata    ({s3_check, s3_data}),
      .rdata    (read_word),
      .bist     (bist),
      .bist_fail(bist_fail)
  );

  assign busy = s1_valid || s2_valid || s3_valid;

endmodule
