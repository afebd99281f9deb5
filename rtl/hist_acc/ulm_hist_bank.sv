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
    input logic next_valid,  // held crossing of the next cycle
    input logic next_discard,
    input logic [$clog2(NUM_SLOTS)-1:0] next_slot,
    input logic [PORTS_PER_BANK-1:0][GROUPS_PER_PORT-1:0] zero,
    input logic [PORTS_PER_BANK-1:0][GROUPS_PER_PORT-1:0][HITCNT_W-1:0] hits,
    input logic [PORTS_PER_BANK-1:0][GROUPS_PER_PORT-1:0] check,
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
  // Two check bits flipped give a nonzero syndrome with even overall parity, which the
  // decoder reports as uncorrectable.
  localparam logic [HCHECK_W-1:0] CHECK_SPOIL = HCHECK_W'(3);

  // SCHEDULE
  // Every stage takes its port from the phase and its bunch and flags from the held crossing,
  // which stays in place from phase 10 of the previous crossing to phase 10 of this one. No
  // copy of them is carried down the pipeline.
  logic decode_slot;
  logic add_slot;
  logic write_slot;
  logic add_port;

  assign decode_slot = xing_valid && ((phase == PHASE_W'(READ_PHASE + 1)) ||
      (phase == PHASE_W'(READ_PHASE + 2)));
  assign add_slot = xing_valid && ((phase == PHASE_W'(READ_PHASE + 2)) ||
      (phase == PHASE_W'(READ_PHASE + 3)));
  assign write_slot = xing_valid && ((phase == PHASE_W'(READ_PHASE + 3)) ||
      (phase == PHASE_W'(READ_PHASE + 4)));
  assign add_port = (phase == PHASE_W'(READ_PHASE + 3));

  // RAM COMMAND
  // The command is decoded a cycle ahead and kept in three copies, so the macro rows are driven
  // from a voter. Phases 1 to 10 always follow the phase before them, but phase 0 may follow 10
  // or 11, so the read of phase 0 is armed in both and issued only when the phase is 0.
  typedef struct packed {
    logic              read;
    logic              write;
    logic              first;  // read port 0 if the phase is 0
    logic [ADDR_W-1:0] addr;
  } command_t;

  logic     [PHASE_W-1:0] phase_next;
  logic                   next_port;
  command_t               command_next;
  command_t               command;
  // A disagreeing copy is outvoted, and the next command rewrites all three.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   command_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign phase_next = phase + PHASE_W'(1);
  assign next_port = (phase_next == PHASE_W'(READ_PHASE + 1)) ||
      (phase_next == PHASE_W'(READ_PHASE + 4));

  always_comb begin
    command_next.read = next_valid && !next_discard &&
        ((phase_next == PHASE_W'(READ_PHASE)) || (phase_next == PHASE_W'(READ_PHASE + 1)));
    command_next.write = next_valid &&
        ((phase_next == PHASE_W'(READ_PHASE + 3)) || (phase_next == PHASE_W'(READ_PHASE + 4)));
    command_next.first = (READ_PHASE == 0) && next_valid && !next_discard &&
        ((phase == PHASE_W'(FREE_PHASE - 1)) || (phase == PHASE_W'(FREE_PHASE)));
    command_next.addr = {next_slot, next_port};
  end

  ulm_tmr_reg #(
      .WIDTH($bits(command_t))
  ) u_command (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (command_next),
      .q       (command),
      .mismatch(command_mismatch)
  );

  // DECODE
  logic       [HWORD_W-1:0] read_word;
  logic       [HDATA_W-1:0] dec_data;
  ulm_hdata_t               dec_groups;
  logic                     dec_sbe;
  logic                     dec_data_fix;
  logic                     dec_dbe;
  logic                     dec_poison;
  ulm_ecc_e                 dec_ecc;
  logic                     decode_readout;
  logic                     decode_normal;

  ulm_secded_dec #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_dec (
      .data    (read_word[HDATA_W-1:0]),
      .check   (read_word[HWORD_W-1:HDATA_W]),
      .data_out(dec_data),
      .sbe     (dec_sbe),
      .data_fix(dec_data_fix),
      .dbe     (dec_dbe)
  );

  assign dec_groups = dec_data;
  assign decode_readout = decode_slot && xing_restart && !xing_discard;
  assign decode_normal = decode_slot && !xing_restart;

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

  // DECODED WORD
  logic s2_dbe;
  logic word_parity;  // even parity of word_data, taken before the register

  always_ff @(posedge clk) begin
    if (decode_slot) begin
      s2_dbe      <= decode_normal && dec_dbe;
      word_data   <= dec_groups;
      word_parity <= (^read_word[HDATA_W-1:0]) ^ dec_data_fix;
      word_ecc    <= dec_ecc;
    end
  end

  // WORD EVENT
  // The event flag, code and tag are kept in three copies, voted and written back every cycle.
  typedef struct packed {
    logic              raise;
    ulm_ev_e           code;
    logic [NTAG_W-1:0] tag;
  } word_event_t;

  word_event_t event_q;
  word_event_t event_next;
  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        event_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    event_next = event_q;
    event_next.raise = !flush && ((decode_readout && (dec_ecc != ECC_OK)) ||
        (decode_normal && (dec_sbe || dec_dbe)));
    if (decode_slot) begin
      if (xing_restart) begin
        event_next.code = (dec_ecc == ECC_CORR) ? EV_HIST_SBE : EV_HIST_DBE;
        event_next.tag  = prev_tag(xing_tag);
      end else begin
        event_next.code = dec_dbe ? EV_HIST_POISON : EV_HIST_SBE;
        event_next.tag  = xing_tag;
      end
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(word_event_t))
  ) u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (event_next),
      .q       (event_q),
      .mismatch(event_mismatch)
  );

  assign word_event      = event_q.raise;
  assign word_event_code = event_q.code;
  assign word_event_tag  = event_q.tag;

  assign word_readout    = add_slot && xing_restart && !xing_discard;
  assign word_port       = add_port;
  assign word_bunch      = xing_bunch;

  // ADD
  // A double-bit error in a normal crossing writes poison, every zero count at
  // 8191 and the hit sums at their maximum. The saturating add keeps it there.
  logic       [GROUPS_PER_PORT-1:0]               add_zero;
  logic       [GROUPS_PER_PORT-1:0][HITCNT_W-1:0] add_hits;
  logic       [GROUPS_PER_PORT-1:0]               add_check;
  ulm_hdata_t                                     sum_groups;

  assign add_zero  = zero[add_port];
  assign add_hits  = hits[add_port];
  assign add_check = check[add_port];

  always_comb begin
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      logic [ZC_W:0] zc_sum;
      logic [HS_W:0] hs_sum;

      zc_sum = {1'b0, word_data[j].zc} + (ZC_W + 1)'(add_zero[j]);
      hs_sum = {1'b0, word_data[j].hs} + (HS_W + 1)'(add_hits[j]);
      if (xing_restart) begin
        sum_groups[j].zc = ZC_W'(add_zero[j]);
        sum_groups[j].hs = HS_W'(add_hits[j]);
      end else if (s2_dbe) begin
        sum_groups[j].zc = ZC_POISON;
        sum_groups[j].hs = HS_MAX;
      end else begin
        sum_groups[j].zc = zc_sum[ZC_W] ? ZC_POISON : zc_sum[ZC_W-1:0];
        sum_groups[j].hs = hs_sum[HS_W] ? HS_MAX : hs_sum[HS_W-1:0];
      end
    end
  end

  // ADD CHECK
  // The crossing's counts and the old word are checked beside the adder. A failure writes the
  // word with spoiled check bits, so it is found like a double-bit error.
  logic [GROUPS_PER_PORT-1:0] count_fail;
  logic                       word_fail;
  logic                       add_fail;

  always_comb begin
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      count_fail[j] = ^{add_hits[j], add_zero[j], add_check[j]};
    end
  end

  // The double-bit flag is checked against the stored status, which the decoder sets to
  // ECC_UNCORR exactly when it raises the flag, so a flip in either spoils the word.
  assign word_fail = !xing_restart &&
      (((^word_data) != word_parity) || (s2_dbe != (word_ecc == ECC_UNCORR)));
  assign add_fail = (count_fail != '0) || word_fail;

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

  // WRITE-BACK
  ulm_hdata_t                s3_data;
  logic       [HCHECK_W-1:0] s3_check;

  always_ff @(posedge clk) begin
    if (add_slot) begin
      s3_data  <= sum_groups;
      s3_check <= add_fail ? (sum_check ^ CHECK_SPOIL) : sum_check;
    end
  end

  // BANK RAM
  logic              ram_ce;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_ce   = command.read || command.write || (command.first && (phase == '0));
  assign ram_we   = command.write;
  assign ram_addr = command.addr;

  ulm_sram_sp #(
      .WORDS(BANK_WORDS),
      .BITS (HWORD_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (ram_ce),
      .we       (ram_we),
      .addr     (ram_addr),
      .wdata    ({s3_check, s3_data}),
      .rdata    (read_word),
      .bist     (bist),
      .bist_fail(bist_fail)
  );

  assign busy = decode_slot || add_slot || write_slot;

endmodule
