// Lemma for the auxiliary histogram's proof: a codeword of either width decodes clean.
module ulm_aux_secded_lemma
  import ulm_pkg::*;
(
    input logic [AUX_CW01_DATA_W-1:0] bin_data,
    input logic [ AUX_CW2_DATA_W-1:0] rest_data
);

  logic [    AUX_CHECK_W-1:0] bin_check;
  logic [AUX_CW01_DATA_W-1:0] bin_out;
  logic                       bin_sbe;
  logic                       bin_dbe;
  logic [    AUX_CHECK_W-1:0] rest_check;
  logic [ AUX_CW2_DATA_W-1:0] rest_out;
  logic                       rest_sbe;
  logic                       rest_dbe;

  // BIN CODEWORD
  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_bin_enc (
      .data (bin_data),
      .check(bin_check)
  );

  ulm_secded_dec #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_bin_dec (
      .data    (bin_data),
      .check   (bin_check),
      .data_out(bin_out),
      .sbe     (bin_sbe),
      .data_fix(),
      .dbe     (bin_dbe)
  );

  // COINCIDENCE AND OUT-OF-TIME CODEWORD
  ulm_secded_enc #(
      .DATA_W (AUX_CW2_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_rest_enc (
      .data (rest_data),
      .check(rest_check)
  );

  ulm_secded_dec #(
      .DATA_W (AUX_CW2_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_rest_dec (
      .data    (rest_data),
      .check   (rest_check),
      .data_out(rest_out),
      .sbe     (rest_sbe),
      .data_fix(),
      .dbe     (rest_dbe)
  );

  always_comb assert ((bin_out == bin_data) && !bin_sbe && !bin_dbe);
  always_comb assert ((rest_out == rest_data) && !rest_sbe && !rest_dbe);

endmodule
