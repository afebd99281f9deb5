// Header fields, integrals and untrusted bitmaps of the record slots, each word with parity.
module ulm_fmt_fields #(
    parameter int SLOT_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [ulm_pkg::CHIP_ID_W-1:0] chip_id,
    input logic sec_aux,  // auxiliary section of the record being sent
    input logic sec_bkg,  // background section of the record being sent
    // claim
    input logic claim,
    input logic [SLOT_W-1:0] claim_slot,
    input logic [31:0] skip_count,
    input logic skip_par,
    input logic [ulm_pkg::LEN_W-1:0] orbit_len,
    input logic [ulm_pkg::NSIZE_W-1:0] nibble_size,
    input logic [ulm_pkg::K_W-1:0] afterglow_k,
    // fill and correction results
    input logic mask_wr,
    input logic [SLOT_W-1:0] mask_slot,
    input logic [ulm_pkg::NUM_GROUPS-1:0] mask,
    input logic int_wr,
    input logic [SLOT_W-1:0] int_slot,
    input logic [5:0] int_idx,
    input logic [ulm_pkg::INT_W-1:0] int_data,
    input logic pedestal_wr,
    input logic [SLOT_W-1:0] pedestal_slot,
    input logic [ulm_pkg::MUC_W-1:0] pedestal,
    // untrusted flags, with each slot's bunch write
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] flag_wr,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0] flag_from_mu,
    input logic [ulm_pkg::NUM_REC_SLOTS-1:0][$clog2(ulm_pkg::NUM_SLOTS)-1:0] flag_addr,
    input logic mu_flag,
    input logic ag_flag,
    // map of the record being sent
    input logic map_wr,
    input ulm_pkg::ulm_map_t map_in,
    input logic [ulm_pkg::NTAG_W-1:0] map_tag,  // tag of the slot
    // send side
    input logic [SLOT_W-1:0] send_slot,
    output logic [ulm_pkg::REC_HDR_WORDS-1:0][31:0] header,
    output logic [ulm_pkg::LEN_W-1:0] send_len,
    output logic [ulm_pkg::MUC_W-1:0] send_pedestal,
    output logic header_bad,
    input logic [ulm_pkg::BUNCH_W-6:0] untrusted_idx,
    output logic [31:0] untrusted_word,
    output logic untrusted_word_par,
    output logic untrusted_bad,
    input logic [5:0] integral_idx,
    output logic [31:0] integral_word,
    output logic integral_word_par,
    output logic integral_bad,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0][31:0] slot_skip,
    output logic [ulm_pkg::NUM_REC_SLOTS-1:0] slot_skip_par
);
  import ulm_pkg::*;

  localparam int ADDR_W = $clog2(NUM_SLOTS);
  localparam int UNTRUSTED_WORDS = (NUM_SLOTS + 31) / 32;
  localparam int NUM_INTEGRALS = 2 * NUM_GROUPS;
  localparam int MAP_WORDS = $bits(ulm_map_t) / 32;  // words 7 to 17, nibble and first orbit

  // HEADER FIELDS
  logic [NUM_REC_SLOTS-1:0][     LEN_W-1:0] slot_len;
  logic [NUM_REC_SLOTS-1:0][   NSIZE_W-1:0] slot_nsize;
  logic [NUM_REC_SLOTS-1:0][       K_W-1:0] slot_k;
  logic [NUM_REC_SLOTS-1:0][NUM_GROUPS-1:0] slot_mask;
  logic [NUM_REC_SLOTS-1:0][     MUC_W-1:0] slot_pedestal;
  logic [NUM_REC_SLOTS-1:0]                 skip_field_par;
  logic [NUM_REC_SLOTS-1:0]                 geometry_par;
  logic [NUM_REC_SLOTS-1:0]                 mask_par;
  logic [NUM_REC_SLOTS-1:0]                 pedestal_par;
  logic [        INT_W-1:0]                 slot_integral  [NUM_REC_SLOTS] [NUM_INTEGRALS];
  logic [NUM_INTEGRALS-1:0]                 integral_par   [NUM_REC_SLOTS];

  // The skip count copied into a header keeps its own parity bit, so an upset in the counter
  // shows in the record that reports it.
  always_ff @(posedge clk) begin
    if (claim) begin
      slot_skip[claim_slot]      <= skip_count;
      skip_field_par[claim_slot] <= skip_par;
      slot_len[claim_slot]       <= orbit_len;
      slot_nsize[claim_slot]     <= nibble_size;
      slot_k[claim_slot]         <= afterglow_k;
      geometry_par[claim_slot]   <= ^{orbit_len, nibble_size, afterglow_k};
    end
    if (mask_wr) begin
      slot_mask[mask_slot] <= mask;
      mask_par[mask_slot]  <= ^mask;
    end
    if (int_wr) begin
      slot_integral[int_slot][int_idx] <= int_data;
      integral_par[int_slot][int_idx]  <= ^int_data;
    end
    if (pedestal_wr) begin
      slot_pedestal[pedestal_slot] <= pedestal;
      pedestal_par[pedestal_slot]  <= ^pedestal;
    end
  end

  assign slot_skip_par = skip_field_par;

  // MAP COPY
  // A map of another nibble, after an upset in a request tag, counts as a failing header word.
  ulm_map_t                    map_q;
  logic     [   MAP_WORDS-1:0] map_par;
  logic     [MAP_WORDS*32-1:0] map_flat;
  logic                        map_other;

  assign map_flat = map_q[MAP_WORDS*32-1:0];

  always_ff @(posedge clk) begin
    if (map_wr) begin
      map_q     <= map_in;
      map_other <= map_in.nibble[NTAG_W-1:0] != map_tag;
      for (int w = 0; w < MAP_WORDS; w++) map_par[w] <= ^map_in[32*w+:32];
    end
  end

  // UNTRUSTED BITMAP
  // The mu unit writes the bunches in order, so its write of bit 0 starts the word afresh. The
  // afterglow can only add untrusted bunches, so its flag is ORed in. Each word keeps a parity bit.
  // The arrays are packed flip-flops, which synthesis does not take for a memory.
  logic [NUM_REC_SLOTS-1:0][UNTRUSTED_WORDS-1:0][31:0] untrusted_bits;
  logic [NUM_REC_SLOTS-1:0][UNTRUSTED_WORDS-1:0]       untrusted_par;

  // The write request is registered twice. The first stage decodes the slot states and reads the
  // old bit, and the second writes the bit and its word's parity, so neither the decode nor the
  // 4,096-way read meets the bit enables. The read takes the bit from the second stage when that
  // stage writes the same word.
  logic [NUM_REC_SLOTS-1:0]                            flag_wr_q;
  logic [NUM_REC_SLOTS-1:0]                            flag_from_mu_q;
  logic [NUM_REC_SLOTS-1:0][         ADDR_W-1:0]       flag_addr_q;
  logic [NUM_REC_SLOTS-1:0]                            flag_bit_q;
  logic [NUM_REC_SLOTS-1:0]                            flag_par_q;
  logic [NUM_REC_SLOTS-1:0]                            write_q;
  logic [NUM_REC_SLOTS-1:0]                            from_mu_q;
  logic [NUM_REC_SLOTS-1:0][         ADDR_W-1:0]       write_addr_q;
  logic [NUM_REC_SLOTS-1:0]                            new_bit_q;
  logic [NUM_REC_SLOTS-1:0]                            write_par_q;
  logic [NUM_REC_SLOTS-1:0]                            old_bit_q;
  logic [NUM_REC_SLOTS-1:0]                            old_bit;
  logic [NUM_REC_SLOTS-1:0]                            flag_bit;
  logic [NUM_REC_SLOTS-1:0]                            request_bad;
  logic [NUM_REC_SLOTS-1:0]                            bitmap_bad;  // slot's bitmap sent as all ones

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) flag_bit[s] = flag_from_mu[s] ? mu_flag : ag_flag;
  end

  // Both stages carry a parity bit per slot, formed from the stage before. A write request that
  // fails it may have gone to a wrong bit, so the whole bitmap of its slot is then sent as all ones.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_wr_q      <= '0;
      flag_from_mu_q <= '0;
      flag_addr_q    <= '0;
      flag_bit_q     <= '0;
      flag_par_q     <= '0;
      write_q        <= '0;
      from_mu_q      <= '0;
      write_addr_q   <= '0;
      new_bit_q      <= '0;
      write_par_q    <= '0;
    end else begin
      flag_wr_q      <= flag_wr;
      flag_from_mu_q <= flag_from_mu;
      flag_addr_q    <= flag_addr;
      flag_bit_q     <= flag_bit;
      write_q        <= flag_wr_q;
      from_mu_q      <= flag_from_mu_q;
      write_addr_q   <= flag_addr_q;
      new_bit_q      <= flag_bit_q;
      for (int s = 0; s < NUM_REC_SLOTS; s++) begin
        flag_par_q[s]  <= ^{flag_wr[s], flag_from_mu[s], flag_addr[s], flag_bit[s]};
        write_par_q[s] <= ^{flag_wr_q[s], flag_from_mu_q[s], flag_addr_q[s], flag_bit_q[s]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) old_bit_q[s] <= old_bit[s];
  end

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      request_bad[s] = (^{flag_wr_q[s], flag_from_mu_q[s], flag_addr_q[s], flag_bit_q[s], flag_par_q[s]}) ||
          (^{write_q[s], from_mu_q[s], write_addr_q[s], new_bit_q[s], write_par_q[s]});
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (!rst_n || (claim && (claim_slot == SLOT_W'(s)))) bitmap_bad[s] <= 1'b0;
      else if (request_bad[s]) bitmap_bad[s] <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      logic stored;
      logic same_word;
      stored = untrusted_bits[s][flag_addr_q[s][ADDR_W-1:5]][flag_addr_q[s][4:0]];
      same_word = write_q[s] && (write_addr_q[s][ADDR_W-1:5] == flag_addr_q[s][ADDR_W-1:5]);
      old_bit[s] = stored;
      if (same_word && from_mu_q[s] && (write_addr_q[s][4:0] == '0)) old_bit[s] = 1'b0;
      if (same_word && (write_addr_q[s][4:0] == flag_addr_q[s][4:0])) begin
        old_bit[s] = from_mu_q[s] ? new_bit_q[s] : (stored || new_bit_q[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      logic [ADDR_W-6:0] word_idx;
      logic [       4:0] bit_idx;
      word_idx = write_addr_q[s][ADDR_W-1:5];
      bit_idx  = write_addr_q[s][4:0];
      if (write_q[s]) begin
        if (from_mu_q[s]) begin
          if (bit_idx == '0) begin
            untrusted_bits[s][word_idx] <= {31'b0, new_bit_q[s]};
            untrusted_par[s][word_idx]  <= new_bit_q[s];
          end else begin
            untrusted_bits[s][word_idx][bit_idx] <= new_bit_q[s];
            untrusted_par[s][word_idx] <= untrusted_par[s][word_idx] ^ old_bit_q[s] ^ new_bit_q[s];
          end
        end else if (new_bit_q[s]) begin
          untrusted_bits[s][word_idx][bit_idx] <= 1'b1;
          untrusted_par[s][word_idx] <= untrusted_par[s][word_idx] ^ !old_bit_q[s];
        end
      end
    end
  end

  // HEADER WORDS
  assign send_len      = slot_len[send_slot];
  assign send_pedestal = slot_pedestal[send_slot];

  always_comb begin
    header[REC_FORMAT] = {REC_MAGIC, REC_VERSION, 3'b0, chip_id, 10'b0, sec_bkg, sec_aux};
    header[REC_NIBBLE] = map_q.nibble;
    header[REC_FIRST_ORB] = map_q.first_orbit;
    header[REC_GEOMETRY] = {
      slot_k[send_slot], 4'b0, slot_nsize[send_slot], 3'b0, slot_len[send_slot]
    };
    header[REC_VALID_MASK] = slot_mask[send_slot];
    header[REC_SKIP] = slot_skip[send_slot];
    header[REC_PEDESTAL] = 32'(signed'(slot_pedestal[send_slot]));
    for (int w = REC_MAP; w <= REC_SCAN; w++) begin
      header[w] = map_flat[32*(REC_SCAN-w)+:32];
    end
  end

  // PARITY CHECKS
  always_comb begin
    header_bad = (^{slot_skip[send_slot], skip_field_par[send_slot]} != 1'b0) ||
        (^{slot_len[send_slot], slot_nsize[send_slot], slot_k[send_slot], geometry_par[send_slot]}
         != 1'b0) || (^{slot_mask[send_slot], mask_par[send_slot]} != 1'b0) ||
        (^{slot_pedestal[send_slot], pedestal_par[send_slot]} != 1'b0) || map_other;
    for (int w = 0; w < MAP_WORDS; w++) begin
      if (^{map_flat[32*w+:32], map_par[w]} != 1'b0) header_bad = 1'b1;
    end
  end

  // A bitmap word with bad parity goes out as all ones, so its bunches are marked untrusted.
  logic [31:0] untrusted_stored;
  logic        untrusted_stored_par;
  logic [31:0] integral_stored;

  always_comb begin
    untrusted_stored     = '0;
    untrusted_stored_par = 1'b0;
    for (int w = 0; w < UNTRUSTED_WORDS; w++) begin
      if (untrusted_idx == (BUNCH_W - 5)'(w)) begin
        untrusted_stored     = untrusted_bits[send_slot][w];
        untrusted_stored_par = untrusted_par[send_slot][w];
      end
    end
    untrusted_bad = (^{untrusted_stored, untrusted_stored_par} != 1'b0) || bitmap_bad[send_slot];
    untrusted_word = untrusted_bad ? '1 : untrusted_stored;
    untrusted_word_par = !untrusted_bad && untrusted_stored_par;
  end

  // The parity of the word sent goes with it to the sender: 0 for a word of all ones.
  logic integral_stored_par;

  assign integral_stored     = slot_integral[send_slot][integral_idx];
  assign integral_stored_par = integral_par[send_slot][integral_idx];
  assign integral_bad        = ^{integral_stored, integral_stored_par} != 1'b0;
  assign integral_word       = integral_bad ? INT_POISON : integral_stored;
  assign integral_word_par   = !integral_bad && integral_stored_par;

endmodule
