// Record word sequencer, CRC-32, skid FIFO and AXI4-Stream master.
module ulm_fmt_sender (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic abort,  // cut the open record
    input logic header_parity,  // a header field failed
    input logic [ulm_pkg::LEN_W-1:0] orbit_len,
    input logic [ulm_pkg::MUC_W-1:0] pedestal,
    input logic [ulm_pkg::REC_HDR_WORDS-1:0][31:0] header,
    input logic aux_on,  // record carries the auxiliary section
    input logic bkg_on,  // record carries the background section
    output logic rd_req,
    output logic [$clog2(ulm_pkg::NUM_SLOTS)-1:0] rd_addr,
    input logic rd_valid,
    input logic [ulm_pkg::SLOT_DATA_W-1:0] rd_data,
    input logic [ulm_pkg::SLOT_CHECK_W-1:0] rd_check,  // stored check bits of the word
    input logic rd_sbe,
    input logic rd_dbe,
    output logic aux_rd_req,
    output logic [$clog2(ulm_pkg::NUM_SLOTS)-1:0] aux_rd_addr,
    input logic aux_rd_valid,
    input ulm_pkg::ulm_aux_word_t aux_rd_word,  // codewords as stored, one cycle after the RAM read
    output logic [ulm_pkg::BUNCH_W-6:0] untrusted_idx,
    input logic [31:0] untrusted_word,
    input logic untrusted_word_par,
    output logic untrusted_fetch,
    output logic [5:0] integral_idx,
    input logic [31:0] integral_word,
    input logic integral_word_par,
    input logic integral_bad,
    output logic integral_fetch,
    output logic bkg_select,  // background sum to be read from the slot
    output logic [$clog2(ulm_pkg::NUM_GROUPS)-1:0] bkg_select_idx,
    input logic [31:0] bkg_word,
    input logic bkg_word_par,
    input logic bkg_bad,
    output logic [$clog2(ulm_pkg::NUM_GROUPS)-1:0] bkg_idx,
    output logic bkg_fetch,
    output logic slot_sbe,  // bunch word arrived corrected
    output logic slot_dbe,  // bunch word arrived uncorrectable
    output logic [ulm_pkg::BUNCH_W-1:0] slot_bunch,
    output logic busy,
    output logic done,
    output logic fault,  // own state failed
    output logic fault_parity,  // with fault: a counter
    output logic cut_done,  // with done: record was cut
    output logic word_fail,  // a record word failed its check, first of the record
    output logic [31:0] m_axis_tdata,
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic m_axis_tlast
);
  import ulm_pkg::*;

  localparam int IDX_W = LEN_W + 3;  // eight words per bunch in the auxiliary section
  localparam int ADDR_W = $clog2(NUM_SLOTS);
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_AW = $clog2(FIFO_DEPTH);
  localparam int NUM_INTEGRALS = 2 * NUM_GROUPS;
  localparam int TRAILER_WORDS = 2;
  localparam logic [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;

  // Legal codes have even parity, so one flipped bit always gives an illegal code. The four-bit
  // codes of the first sections keep their values with a leading zero.
  typedef enum logic [4:0] {
    SEC_IDLE      = 5'b00000,
    SEC_HEADER    = 5'b00011,
    SEC_BUNCH     = 5'b00101,
    SEC_UNTRUSTED = 5'b00110,
    SEC_INTEGRAL  = 5'b01001,
    SEC_TRAILER   = 5'b01010,
    SEC_CRC       = 5'b01100,
    SEC_AUX       = 5'b01111,
    SEC_BKG       = 5'b10001
  } section_e;

  function automatic logic section_legal(input section_e code);
    return (code == SEC_IDLE) || (code == SEC_HEADER) || (code == SEC_BUNCH) ||
        (code == SEC_UNTRUSTED) || (code == SEC_INTEGRAL) || (code == SEC_AUX) ||
        (code == SEC_BKG) || (code == SEC_TRAILER) || (code == SEC_CRC);
  endfunction

  typedef struct packed {
    logic             valid;
    section_e         section;
    logic [IDX_W-1:0] idx;
  } word_desc_t;

  // RECORD GEOMETRY
  // The section flags are taken with the geometry and share its parity bit.
  logic [LEN_W-1:0] length_q;
  logic [IDX_W-1:0] untrusted_words;
  logic             aux_q;
  logic             bkg_q;
  logic             geometry_par;
  logic             aux_follows;
  logic [LEN_W-1:0] untrusted_count;

  assign untrusted_count = (orbit_len + LEN_W'(31)) >> 5;

  always_ff @(posedge clk) begin
    if (start) begin
      length_q        <= orbit_len;
      untrusted_words <= IDX_W'(untrusted_count);
      aux_q           <= aux_on;
      bkg_q           <= bkg_on;
      geometry_par    <= ^{orbit_len, untrusted_count, aux_on, bkg_on};
    end
  end

  assign aux_follows = aux_q && (length_q != '0);

  // ISSUE
  section_e             section;
  logic     [IDX_W-1:0] idx;
  logic                 idx_par;
  logic     [FIFO_AW:0] reserved;  // words issued and not yet in the output register
  logic                 reserved_par;
  logic                 issue;
  logic                 load;
  logic                 section_end;
  logic                 cut;  // record cut after a fault, waiting to send its CRC word
  logic                 cut_now;
  logic                 record_open;

  assign issue = record_open && (section != SEC_IDLE) && section_legal(
      section
  ) && !cut && (reserved < (FIFO_AW + 1)'(FIFO_DEPTH));

  always_comb begin
    unique case (section)
      SEC_HEADER:    section_end = idx == IDX_W'(REC_HDR_WORDS - 1);
      SEC_BUNCH:     section_end = idx == IDX_W'(length_q - 1'b1);
      SEC_UNTRUSTED: section_end = idx == untrusted_words - 1'b1;
      SEC_INTEGRAL:  section_end = idx == IDX_W'(NUM_INTEGRALS - 1);
      SEC_AUX:       section_end = idx == IDX_W'({length_q - LEN_W'(1), 3'b111});
      SEC_BKG:       section_end = idx == IDX_W'(REC_BKG_WORDS - 1);
      SEC_TRAILER:   section_end = idx == IDX_W'(TRAILER_WORDS - 1);
      default:       section_end = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      section <= SEC_IDLE;
      idx     <= '0;
      idx_par <= 1'b0;
    end else if (start) begin
      section <= SEC_HEADER;
      idx     <= '0;
      idx_par <= 1'b0;
    end else if (cut_now || !section_legal(section) || !record_open) begin
      section <= SEC_IDLE;
      idx     <= '0;
      idx_par <= 1'b0;
    end else if (issue) begin
      idx     <= idx + 1'b1;
      idx_par <= ^(idx + 1'b1);
      if (section_end) begin
        idx     <= '0;
        idx_par <= 1'b0;
        unique case (section)
          SEC_HEADER:    section <= (length_q == '0) ? SEC_INTEGRAL : SEC_BUNCH;
          SEC_BUNCH:     section <= SEC_UNTRUSTED;
          SEC_UNTRUSTED: section <= SEC_INTEGRAL;
          SEC_INTEGRAL:  section <= aux_follows ? SEC_AUX : (bkg_q ? SEC_BKG : SEC_TRAILER);
          SEC_AUX:       section <= bkg_q ? SEC_BKG : SEC_TRAILER;
          SEC_BKG:       section <= SEC_TRAILER;
          SEC_TRAILER:   section <= SEC_CRC;
          default:       section <= SEC_IDLE;
        endcase
      end
    end
  end

  assign rd_req      = issue && (section == SEC_BUNCH);
  assign rd_addr     = idx[ADDR_W-1:0];
  assign aux_rd_req  = issue && (section == SEC_AUX) && (idx[2:0] == 3'd0);
  assign aux_rd_addr = idx[ADDR_W+2:3];

  // DESCRIPTOR PIPELINE
  // Three stages match the slot read latency, so every word kind arrives in order. The stages are
  // triplicated, because a lost or repeated descriptor would also leave the reservation count off.
  word_desc_t [SLOT_RD_LAT:1] desc;
  word_desc_t [SLOT_RD_LAT:1] desc_next;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       desc_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    desc_next = '0;
    if (!cut_now) begin
      desc_next[1] = '{valid: issue, section: section, idx: idx};
      for (int s = 2; s <= SLOT_RD_LAT; s++) desc_next[s] = desc[s-1];
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(desc))
  ) u_desc (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (desc_next),
      .q       (desc),
      .mismatch(desc_mismatch)
  );

  // WORD ASSEMBLY
  word_desc_t               arrive;
  logic       [       31:0] word;
  logic       [       31:0] header_word;
  logic       [       15:0] sbe_count;
  logic       [       15:0] dbe_count;
  logic                     first_dbe_valid;
  logic       [BUNCH_W-1:0] first_dbe_bunch;
  logic                     trailer_par;
  logic                     integral_parity;
  logic                     bkg_parity;
  logic       [    MUC_W:0] corrected_wide;
  logic       [  MUC_W-1:0] corrected;
  logic       [       31:0] untrusted_mask;
  logic       [        4:0] tail_bits;
  logic       [       31:0] aux_word;

  assign arrive = desc[SLOT_RD_LAT];

  // Register-held words are fetched one stage early to keep the wide muxes off the word path. Each
  // fetch register keeps the parity of the word it took. A background sum is selected one stage
  // earlier still, so that the 64-way select and its parity check fall in separate cycles.
  word_desc_t        fetch;
  word_desc_t        select;
  logic       [31:0] header_q;
  logic       [31:0] untrusted_q;
  logic       [31:0] integral_q;
  logic       [31:0] bkg_sum_q;
  logic              header_par_q;
  logic              untrusted_par_q;
  logic              integral_par_q;
  logic              bkg_sum_par_q;

  assign fetch           = desc[SLOT_RD_LAT-1];
  assign select          = desc[SLOT_RD_LAT-2];
  assign untrusted_idx   = fetch.idx[BUNCH_W-6:0];
  assign integral_idx    = fetch.idx[5:0];
  assign untrusted_fetch = fetch.valid && (fetch.section == SEC_UNTRUSTED);
  assign integral_fetch  = fetch.valid && (fetch.section == SEC_INTEGRAL);
  assign bkg_select      = select.valid && (select.section == SEC_BKG);
  assign bkg_select_idx  = select.idx[$clog2(NUM_GROUPS)-1:0];
  assign bkg_idx         = fetch.idx[$clog2(NUM_GROUPS)-1:0];
  assign bkg_fetch       = fetch.valid && (fetch.section == SEC_BKG);

  always_comb begin
    header_word = '0;
    for (int w = 0; w < REC_HDR_WORDS; w++) begin
      if (fetch.idx == IDX_W'(w)) header_word = header[w];
    end
  end

  always_ff @(posedge clk) begin
    if (fetch.valid && (fetch.section == SEC_HEADER)) begin
      header_q     <= header_word;
      header_par_q <= ^header_word;
    end
    if (untrusted_fetch) begin
      untrusted_q     <= untrusted_word;
      untrusted_par_q <= untrusted_word_par;
    end
    if (integral_fetch) begin
      integral_q     <= integral_word;
      integral_par_q <= integral_word_par;
    end
    if (bkg_fetch) begin
      bkg_sum_q     <= bkg_word;
      bkg_sum_par_q <= bkg_word_par;
    end
  end

  // AUXILIARY WORDS
  // The codewords are held with their check bits and decoded again for every word of the bunch, so
  // an upset in the hold register is corrected or shows in the status, and nothing unchecked lies
  // between the slot RAM and the word register. The next bunch's codewords are loaded in the cycle
  // in which the last word of the previous bunch arrives at the latest.
  ulm_aux_word_t aux_hold;
  logic          aux_hold_load;
  logic          aux_hold_ok;  // the read returned
  // A bunch whose read did not return is sent as held with status ECC_UNCORR and a good CRC word. The
  // flag is triplicated, because a flip from 1 to 0 would mark a good bunch uncorrectable. An outvoted
  // copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          aux_hold_ok_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign aux_hold_load = fetch.valid && (fetch.section == SEC_AUX) && (fetch.idx[2:0] == 3'd0);

  always_ff @(posedge clk) begin
    if (aux_hold_load) aux_hold <= aux_rd_word;
  end

  ulm_tmr_reg #(
      .WIDTH(1)
  ) u_aux_hold_ok (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (aux_hold_load),
      .wdata   (aux_rd_valid),
      .q       (aux_hold_ok),
      .mismatch(aux_hold_ok_mismatch)
  );

  ulm_fmt_aux_decode u_aux_decode (
      .hold    (aux_hold),
      .word_idx(arrive.idx[2:0]),
      .read_ok (aux_hold_ok),
      .word    (aux_word)
  );

  assign tail_bits = length_q[4:0];

  always_comb begin
    corrected_wide = {rd_data[31], rd_data[31:16]} - {pedestal[MUC_W-1], pedestal};
    if (corrected_wide[MUC_W] != corrected_wide[MUC_W-1]) begin
      corrected = corrected_wide[MUC_W] ? {1'b1, {(MUC_W - 1) {1'b0}}} : {1'b0, {(MUC_W - 1) {1'b1}}};
    end else begin
      corrected = corrected_wide[MUC_W-1:0];
    end
  end

  always_comb begin
    untrusted_mask = '1;
    if ((arrive.idx == untrusted_words - 1'b1) && (tail_bits != '0)) begin
      untrusted_mask = ~(32'hFFFF_FFFF << tail_bits);
    end
  end

  always_comb begin
    unique case (arrive.section)
      SEC_HEADER:    word = header_q;
      SEC_BUNCH:     word = {corrected, rd_data[15:0]};
      SEC_UNTRUSTED: word = untrusted_q & untrusted_mask;
      SEC_INTEGRAL:  word = integral_q;
      SEC_AUX:       word = aux_word;
      SEC_BKG:       word = bkg_sum_q;
      SEC_TRAILER: begin
        if (arrive.idx[0]) begin
          word = {first_dbe_valid, header_parity, integral_parity, bkg_parity, 16'b0, first_dbe_bunch};
        end else begin
          word = {dbe_count, sbe_count};
        end
      end
      default:       word = '0;
    endcase
  end

  // SLOT ERRORS WHILE SENDING
  logic [       15:0] sbe_next;
  logic [       15:0] dbe_next;
  logic               first_valid_next;
  logic [BUNCH_W-1:0] first_bunch_next;

  always_comb begin
    sbe_next         = sbe_count;
    dbe_next         = dbe_count;
    first_valid_next = first_dbe_valid;
    first_bunch_next = first_dbe_bunch;
    if (arrive.valid && (arrive.section == SEC_BUNCH)) begin
      if (rd_sbe && (sbe_count != '1)) sbe_next = sbe_count + 1'b1;
      if (rd_dbe && (dbe_count != '1)) dbe_next = dbe_count + 1'b1;
      if (rd_dbe && !first_dbe_valid) begin
        first_valid_next = 1'b1;
        first_bunch_next = arrive.idx[BUNCH_W-1:0];
      end
    end
  end

  assign slot_sbe   = arrive.valid && (arrive.section == SEC_BUNCH) && rd_sbe;
  assign slot_dbe   = arrive.valid && (arrive.section == SEC_BUNCH) && rd_dbe;
  assign slot_bunch = arrive.idx[BUNCH_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sbe_count       <= '0;
      dbe_count       <= '0;
      first_dbe_valid <= 1'b0;
      first_dbe_bunch <= '0;
      trailer_par     <= 1'b0;
    end else begin
      sbe_count       <= sbe_next;
      dbe_count       <= dbe_next;
      first_dbe_valid <= first_valid_next;
      first_dbe_bunch <= first_bunch_next;
      trailer_par     <= ^{sbe_next, dbe_next, first_valid_next, first_bunch_next};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) integral_parity <= 1'b0;
    else if (integral_fetch && integral_bad) integral_parity <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) bkg_parity <= 1'b0;
    else if (bkg_fetch && bkg_bad) bkg_parity <= 1'b1;
  end

  // CRC-32
  function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] next;
    next = crc ^ data;
    for (int i = 0; i < 32; i++) begin
      next = next[0] ? ((next >> 1) ^ CRC_POLY_REFLECTED) : (next >> 1);
    end
    return next;
  endfunction

  logic        word_valid;
  logic        word_is_crc;
  logic [31:0] word_q;
  logic [31:0] word_copy;
  logic [31:0] crc;
  logic        push;
  logic [31:0] push_data;

  // The word flags are triplicated, because a lost, repeated or misplaced CRC word would end the
  // record at a wrong place with a matching CRC.
  logic [ 1:0] word_flags;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        word_flags_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_tmr_reg #(
      .WIDTH(2)
  ) u_word_flags (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (cut_now ? 2'b00 : {arrive.valid, arrive.section == SEC_CRC}),
      .q       (word_flags),
      .mismatch(word_flags_mismatch)
  );

  assign word_valid  = word_flags[1];
  assign word_is_crc = word_flags[0];

  always_ff @(posedge clk) begin
    if (arrive.valid) word_q <= word;
  end

  ulm_fmt_copy_reg #(
      .WIDTH(32)
  ) u_word_copy (
      .clk  (clk),
      .clear(1'b0),
      .load (arrive.valid),
      .d    (word),
      .q    (word_copy)
  );

  // WORD CHECKS
  // A record word that fails a check is sent as it is, and the record's CRC word is sent inverted,
  // so the sink discards the record. The fetch registers and the slot read are checked where the word
  // is assembled, and the word register against its copy, in time for the CRC word. An auxiliary
  // read that did not return already shows in the bunch's status, so it raises the event only.
  logic [SLOT_CHECK_W-1:0] rd_check_expected;
  logic                    fetch_bad;
  logic                    aux_lost;
  logic                    word_differs;
  logic                    record_bad;
  logic                    fail_raised;  // the record's event is out
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    record_flags_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_secded_enc #(
      .DATA_W (SLOT_DATA_W),
      .CHECK_W(SLOT_CHECK_W)
  ) u_read_check (
      .data (rd_data),
      .check(rd_check_expected)
  );

  always_comb begin
    fetch_bad = 1'b0;
    if (arrive.valid) begin
      unique case (arrive.section)
        SEC_HEADER:    fetch_bad = ^{header_q, header_par_q};
        SEC_BUNCH:     fetch_bad = !rd_valid || (!rd_sbe && !rd_dbe && (rd_check != rd_check_expected));
        SEC_UNTRUSTED: fetch_bad = ^{untrusted_q, untrusted_par_q};
        SEC_INTEGRAL:  fetch_bad = ^{integral_q, integral_par_q};
        SEC_BKG:       fetch_bad = ^{bkg_sum_q, bkg_sum_par_q};
        default:       fetch_bad = 1'b0;
      endcase
    end
  end

  assign aux_lost     = arrive.valid && (arrive.section == SEC_AUX) && !aux_hold_ok;
  assign word_differs = word_valid && !word_is_crc && (word_q != word_copy);
  assign word_fail    = (fetch_bad || word_differs || aux_lost) && !fail_raised;

  // Both flags are triplicated: a flip of record_bad would invert a good record's CRC word, and a flip
  // of fail_raised would drop or repeat the record's event.
  ulm_tmr_reg #(
      .WIDTH(2)
  ) u_record_flags (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (start ? 2'b00 : {record_bad || fetch_bad || word_differs, fail_raised || word_fail}),
      .q       ({record_bad, fail_raised}),
      .mismatch(record_flags_mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc <= '1;
    end else if (start) begin
      crc <= '1;
    end else if (word_valid && !word_is_crc) begin
      crc <= crc32_word(crc, word_q);
    end
  end

  assign push      = word_valid;
  assign push_data = word_is_crc ? (record_bad ? crc : ~crc) : word_q;

  // SKID FIFO
  logic [FIFO_DEPTH-1:0][32:0] fifo_mem;
  logic [   FIFO_AW-1:0]       fifo_wr;
  logic [   FIFO_AW-1:0]       fifo_rd;
  logic [     FIFO_AW:0]       fifo_count;
  logic [   FIFO_AW-1:0]       fifo_wr_next;
  logic [   FIFO_AW-1:0]       fifo_rd_next;
  logic [     FIFO_AW:0]       fifo_count_next;
  logic [     FIFO_AW:0]       reserved_next;
  logic                        fifo_par;

  assign load = record_open && !cut && (fifo_count != '0) && (!m_axis_tvalid || m_axis_tready);

  always_ff @(posedge clk) begin
    if (push) fifo_mem[fifo_wr] <= {word_is_crc, push_data};
  end

  always_comb begin
    fifo_wr_next    = fifo_wr + FIFO_AW'(push);
    fifo_rd_next    = fifo_rd + FIFO_AW'(load);
    fifo_count_next = fifo_count + (FIFO_AW + 1)'(push) - (FIFO_AW + 1)'(load);
    reserved_next   = reserved + (FIFO_AW + 1)'(issue) - (FIFO_AW + 1)'(load);
  end

  // Between records the counters and pointers are held at zero, so a flip there is gone a cycle
  // later and never sends a word outside a record.
  always_ff @(posedge clk) begin
    if (!rst_n || cut_now || !record_open) begin
      fifo_wr      <= '0;
      fifo_rd      <= '0;
      fifo_count   <= '0;
      reserved     <= '0;
      fifo_par     <= 1'b0;
      reserved_par <= 1'b0;
    end else begin
      fifo_wr      <= fifo_wr_next;
      fifo_rd      <= fifo_rd_next;
      fifo_count   <= fifo_count_next;
      reserved     <= reserved_next;
      fifo_par     <= ^{fifo_wr_next, fifo_rd_next, fifo_count_next};
      reserved_par <= ^reserved_next;
    end
  end

  // FAULT CHECKS
  // Every counter and pointer carries a parity bit, checked in every cycle, and every section
  // code in flight must be legal.
  logic parity_bad;
  logic state_bad;

  assign parity_bad = record_open && ((^{idx, idx_par} != 1'b0) ||
      (^{reserved, reserved_par} != 1'b0) || (^{fifo_wr, fifo_rd, fifo_count, fifo_par} != 1'b0) ||
      (^{sbe_count, dbe_count, first_dbe_valid, first_dbe_bunch, trailer_par} != 1'b0) ||
      (^{length_q, untrusted_words, aux_q, bkg_q, geometry_par} != 1'b0));

  always_comb begin
    state_bad = !section_legal(section);
    for (int s = 1; s <= SLOT_RD_LAT; s++) begin
      if (desc[s].valid && ((desc[s].section == SEC_IDLE) || !section_legal(desc[s].section))) begin
        state_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault        <= 1'b0;
      fault_parity <= 1'b0;
    end else begin
      fault        <= parity_bad || state_bad;
      fault_parity <= parity_bad && !state_bad;
    end
  end

  // RECORD CUT
  // After a fault the words in flight are dropped and one word closes the record with the
  // CRC of the words that the sink has accepted.
  logic [31:0] crc_sent;
  logic        accept;

  assign accept  = m_axis_tvalid && m_axis_tready;
  assign cut_now = (fault || abort) && record_open && !cut && !(m_axis_tvalid && m_axis_tlast);

  always_ff @(posedge clk) begin
    if (!rst_n || start) crc_sent <= '1;
    else if (accept) crc_sent <= crc32_word(crc_sent, m_axis_tdata);
  end

  // RECORD STATE
  // Both bits gate every word that leaves, so they are triplicated: a flip of either would send
  // a word outside a record or stop one in the middle.
  logic       record_open_next;
  logic       cut_next;
  logic [1:0] record_state;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       record_state_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    record_open_next = record_open;
    cut_next         = cut;
    if (start) record_open_next = 1'b1;
    else if (done) record_open_next = 1'b0;
    if (cut_now) cut_next = 1'b1;
    else if (done) cut_next = 1'b0;
  end

  ulm_tmr_reg #(
      .WIDTH(2)
  ) u_record_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({record_open_next, cut_next}),
      .q       (record_state),
      .mismatch(record_state_mismatch)
  );

  assign record_open = record_state[1];
  assign cut         = record_state[0];

  // AXI4-STREAM OUTPUT
  // The CRC word of a cut record waits for an empty output register, to keep TREADY off the CRC
  // logic.
  logic cut_load;

  assign cut_load = record_open && cut && !m_axis_tvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
    end else if (load || cut_load) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tlast  <= cut_load || fifo_mem[fifo_rd][32];
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_load) m_axis_tdata <= ~crc_sent;
    else if (load) m_axis_tdata <= fifo_mem[fifo_rd][31:0];
  end

  assign done     = accept && m_axis_tlast;
  assign cut_done = done && cut;
  assign busy     = (section != SEC_IDLE) || (reserved != '0) || m_axis_tvalid || cut;

endmodule
