// Record word sequencer, CRC-32, skid FIFO and AXI4-Stream master.
module ulm_fmt_sender (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  logic [            ulm_pkg::LEN_W-1:0]       orbit_len,
    input  logic [            ulm_pkg::MUC_W-1:0]       pedestal,
    input  logic [    ulm_pkg::REC_HDR_WORDS-1:0][31:0] header,
    output logic                                        rd_req,
    output logic [$clog2(ulm_pkg::NUM_SLOTS)-1:0]       rd_addr,
    // Read only by the bound checker, which checks the slot read latency.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                        rd_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      ulm_pkg::SLOT_DATA_W-1:0]       rd_data,
    input  logic                                        rd_sbe,
    input  logic                                        rd_dbe,
    output logic [          ulm_pkg::BUNCH_W-6:0]       untrusted_idx,
    input  logic [                          31:0]       untrusted_word,
    output logic [                           5:0]       integral_idx,
    input  logic [                          31:0]       integral_word,
    output logic                                        busy,
    output logic                                        done,
    output logic [                          31:0]       m_axis_tdata,
    output logic                                        m_axis_tvalid,
    input  logic                                        m_axis_tready,
    output logic                                        m_axis_tlast
);
  import ulm_pkg::*;

  localparam int IDX_W = LEN_W;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_AW = $clog2(FIFO_DEPTH);
  localparam int NUM_INTEGRALS = 2 * NUM_GROUPS;
  localparam int TRAILER_WORDS = 2;
  localparam logic [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;

  typedef enum logic [2:0] {
    SEC_HEADER,
    SEC_BUNCH,
    SEC_UNTRUSTED,
    SEC_INTEGRAL,
    SEC_TRAILER,
    SEC_CRC
  } section_e;

  typedef struct packed {
    logic             valid;
    section_e         section;
    logic [IDX_W-1:0] idx;
  } word_desc_t;

  // RECORD GEOMETRY
  logic [LEN_W-1:0] length_q;
  logic [IDX_W-1:0] untrusted_words;

  always_ff @(posedge clk) begin
    if (start) begin
      length_q        <= orbit_len;
      untrusted_words <= IDX_W'((orbit_len + LEN_W'(31)) >> 5);
    end
  end

  // ISSUE
  logic                 issuing;
  section_e             section;
  logic     [IDX_W-1:0] idx;
  logic     [FIFO_AW:0] reserved;  // words issued and not yet in the output register
  logic                 issue;
  logic                 load;
  logic                 section_end;

  assign issue = issuing && (reserved < (FIFO_AW + 1)'(FIFO_DEPTH));

  always_comb begin
    unique case (section)
      SEC_HEADER:    section_end = idx == IDX_W'(REC_HDR_WORDS - 1);
      SEC_BUNCH:     section_end = idx == IDX_W'(length_q - 1'b1);
      SEC_UNTRUSTED: section_end = idx == untrusted_words - 1'b1;
      SEC_INTEGRAL:  section_end = idx == IDX_W'(NUM_INTEGRALS - 1);
      SEC_TRAILER:   section_end = idx == IDX_W'(TRAILER_WORDS - 1);
      default:       section_end = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      section <= SEC_HEADER;
      idx     <= '0;
    end else if (start) begin
      issuing <= 1'b1;
      section <= SEC_HEADER;
      idx     <= '0;
    end else if (issue) begin
      idx <= idx + 1'b1;
      if (section_end) begin
        idx <= '0;
        unique case (section)
          SEC_HEADER:    section <= (length_q == '0) ? SEC_INTEGRAL : SEC_BUNCH;
          SEC_BUNCH:     section <= SEC_UNTRUSTED;
          SEC_UNTRUSTED: section <= SEC_INTEGRAL;
          SEC_INTEGRAL:  section <= SEC_TRAILER;
          SEC_TRAILER:   section <= SEC_CRC;
          default: begin
            section <= SEC_HEADER;
            issuing <= 1'b0;
          end
        endcase
      end
    end
  end

  assign rd_req  = issue && (section == SEC_BUNCH);
  assign rd_addr = idx[$clog2(NUM_SLOTS)-1:0];

  // DESCRIPTOR PIPELINE
  // Three stages match the slot read latency, so every word kind arrives in order.
  word_desc_t [SLOT_RD_LAT:1] desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc <= '0;
    end else begin
      desc[1] <= '{valid: issue, section: section, idx: idx};
      for (int s = 2; s <= SLOT_RD_LAT; s++) desc[s] <= desc[s-1];
    end
  end

  // WORD ASSEMBLY
  word_desc_t               arrive;
  logic       [       31:0] word;
  logic       [       31:0] header_word;
  logic       [       15:0] sbe_count;
  logic       [       15:0] dbe_count;
  logic                     first_dbe_valid;
  logic       [BUNCH_W-1:0] first_dbe_bunch;
  logic       [    MUC_W:0] corrected_wide;
  logic       [  MUC_W-1:0] corrected;
  logic       [       31:0] untrusted_mask;
  logic       [        4:0] tail_bits;

  assign arrive = desc[SLOT_RD_LAT];

  // Register-held words are fetched one stage early to keep the wide muxes off the word path.
  word_desc_t        fetch;
  logic       [31:0] header_q;
  logic       [31:0] untrusted_q;
  logic       [31:0] integral_q;

  assign fetch         = desc[SLOT_RD_LAT-1];
  assign untrusted_idx = fetch.idx[BUNCH_W-6:0];
  assign integral_idx  = fetch.idx[5:0];

  always_comb begin
    header_word = '0;
    for (int w = 0; w < REC_HDR_WORDS; w++) begin
      if (fetch.idx == IDX_W'(w)) header_word = header[w];
    end
  end

  always_ff @(posedge clk) begin
    if (fetch.valid && (fetch.section == SEC_HEADER)) header_q <= header_word;
    if (fetch.valid && (fetch.section == SEC_UNTRUSTED)) untrusted_q <= untrusted_word;
    if (fetch.valid && (fetch.section == SEC_INTEGRAL)) integral_q <= integral_word;
  end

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
      SEC_TRAILER: begin
        if (arrive.idx[0]) word = {first_dbe_valid, 19'b0, first_dbe_bunch};
        else word = {dbe_count, sbe_count};
      end
      default:       word = '0;
    endcase
  end

  // SLOT ERRORS WHILE SENDING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sbe_count       <= '0;
      dbe_count       <= '0;
      first_dbe_valid <= 1'b0;
      first_dbe_bunch <= '0;
    end else if (start) begin
      sbe_count       <= '0;
      dbe_count       <= '0;
      first_dbe_valid <= 1'b0;
      first_dbe_bunch <= '0;
    end else if (arrive.valid && (arrive.section == SEC_BUNCH)) begin
      if (rd_sbe && (sbe_count != '1)) sbe_count <= sbe_count + 1'b1;
      if (rd_dbe && (dbe_count != '1)) dbe_count <= dbe_count + 1'b1;
      if (rd_dbe && !first_dbe_valid) begin
        first_dbe_valid <= 1'b1;
        first_dbe_bunch <= arrive.idx[BUNCH_W-1:0];
      end
    end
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
  logic [31:0] crc;
  logic        push;
  logic [31:0] push_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid  <= 1'b0;
      word_is_crc <= 1'b0;
    end else begin
      word_valid  <= arrive.valid;
      word_is_crc <= arrive.section == SEC_CRC;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive.valid) word_q <= word;
  end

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
  assign push_data = word_is_crc ? ~crc : word_q;

  // SKID FIFO
  logic [FIFO_DEPTH-1:0][32:0] fifo_mem;
  logic [   FIFO_AW-1:0]       fifo_wr;
  logic [   FIFO_AW-1:0]       fifo_rd;
  logic [     FIFO_AW:0]       fifo_count;

  assign load = (fifo_count != '0) && (!m_axis_tvalid || m_axis_tready);

  always_ff @(posedge clk) begin
    if (push) fifo_mem[fifo_wr] <= {word_is_crc, push_data};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr    <= '0;
      fifo_rd    <= '0;
      fifo_count <= '0;
      reserved   <= '0;
    end else begin
      if (push) fifo_wr <= fifo_wr + 1'b1;
      if (load) fifo_rd <= fifo_rd + 1'b1;
      fifo_count <= fifo_count + (FIFO_AW + 1)'(push) - (FIFO_AW + 1)'(load);
      reserved   <= reserved + (FIFO_AW + 1)'(issue) - (FIFO_AW + 1)'(load);
    end
  end

  // AXI4-STREAM OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
    end else if (load) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tlast  <= fifo_mem[fifo_rd][32];
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) m_axis_tdata <= fifo_mem[fifo_rd][31:0];
  end

  assign done = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign busy = issuing || (reserved != '0) || m_axis_tvalid;

endmodule
