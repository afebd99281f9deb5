// Lemma for the accumulator proof: a word written with its check bits decodes clean.
module ulm_secded_lemma
  import ulm_pkg::*;
(
    input logic [HDATA_W-1:0] data
);

  logic [HCHECK_W-1:0] check;
  logic [ HDATA_W-1:0] data_out;
  logic                sbe;
  logic                dbe;

  ulm_secded_enc #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  ulm_secded_dec #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_dec (
      .data    (data),
      .check   (check),
      .data_out(data_out),
      .sbe     (sbe),
      .data_fix(),
      .dbe     (dbe)
  );

  always_comb assert ((data_out == data) && !sbe && !dbe);

endmodule
