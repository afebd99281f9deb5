// Decode of one bunch's auxiliary codewords into its eight record words.
module ulm_fmt_aux_decode (
    input ulm_pkg::ulm_aux_word_t hold,  // codewords with their check bits
    input logic [2:0] word_idx,
    input logic read_ok,  // the codewords' read returned
    output logic [31:0] word
);
  import ulm_pkg::*;

  // CODEWORD DECODE
  logic         [  AUX_CW01_DATA_W-1:0] bins_low;
  logic         [  AUX_CW01_DATA_W-1:0] bins_high;
  ulm_aux_cw2_t                         counts;
  logic         [                  2:0] sbe;
  logic         [                  2:0] dbe;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [                  2:0] data_fix;  // status counts check-bit fixes as well
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 saturated;
  ulm_ecc_e                             status;
  logic         [2*AUX_CW01_DATA_W-1:0] bin_data;

  ulm_secded_dec #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_dec0 (
      .data    (hold.data0),
      .check   (hold.check0),
      .data_out(bins_low),
      .sbe     (sbe[0]),
      .data_fix(data_fix[0]),
      .dbe     (dbe[0])
  );

  ulm_secded_dec #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_dec1 (
      .data    (hold.data1),
      .check   (hold.check1),
      .data_out(bins_high),
      .sbe     (sbe[1]),
      .data_fix(data_fix[1]),
      .dbe     (dbe[1])
  );

  ulm_secded_dec #(
      .DATA_W (AUX_CW2_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_dec2 (
      .data    (hold.data2),
      .check   (hold.check2),
      .data_out(counts),
      .sbe     (sbe[2]),
      .data_fix(data_fix[2]),
      .dbe     (dbe[2])
  );

  assign bin_data = {bins_high, bins_low};

  // STATUS
  always_comb begin
    saturated = counts.oot == '1;
    for (int k = 0; k < NUM_BINS; k++) begin
      if (bin_data[AUX_BIN_W*k+:AUX_BIN_W] == '1) saturated = 1'b1;
    end
    for (int j = 0; j < NUM_COINC; j++) begin
      if (counts.coinc[j] == '1) saturated = 1'b1;
    end
    if (!read_ok || (dbe != '0)) status = ECC_UNCORR;
    else if (saturated) status = ECC_POISON;
    else if (sbe != '0) status = ECC_CORR;
    else status = ECC_OK;
  end

  // WORD SELECT
  always_comb begin
    unique case (word_idx)
      3'd0: word = bin_data[31:0];
      3'd1: word = bin_data[63:32];
      3'd2: word = bin_data[95:64];
      3'd3: word = bin_data[127:96];
      3'd4: word = bin_data[159:128];
      3'd5: word = {3'b0, counts.coinc[1], 3'b0, counts.coinc[0]};
      3'd6: word = {3'b0, counts.coinc[3], 3'b0, counts.coinc[2]};
      default: word = {status, 10'b0, counts.oot};
    endcase
  end

endmodule
