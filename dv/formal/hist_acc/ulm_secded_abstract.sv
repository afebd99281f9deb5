// Stand-in code for the data proof: a plain code and a decoder that is exact on codewords only.

// The data proof takes these in place of the extended Hamming code. The encoder is any
// fixed function, here the low data bits, and the decoder returns the data clean for a
// codeword and free values otherwise. The ecc task proves that the real decoder returns
// every real codeword clean. The accumulator stores and moves check bits, and flips two
// of them after a failed add check, without looking into them. A run with the real code
// therefore maps onto a run with this one, each word's check bits XORed with the
// difference of the two codes over its data, and the decoder's free values chosen as the
// real decoder's outputs on non-codewords.
module ulm_secded_enc #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  assign check = data[CHECK_W-1:0];

endmodule

module ulm_secded_dec #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] data_out,
    output logic               sbe,
    output logic               data_fix,
    output logic               dbe
);

  // Left undriven, so the proof takes them as free in every cycle
  logic [DATA_W-1:0] free_data;
  logic              free_sbe;
  logic              free_dbe;

  always_comb begin
    if (check == data[CHECK_W-1:0]) begin
      data_out = data;
      sbe      = 1'b0;
      dbe      = 1'b0;
    end else begin
      data_out = free_data;
      sbe      = free_sbe;
      dbe      = free_dbe;
    end
  end

  // The real decoder flips at most one data bit, and this flag says whether it did
  assign data_fix = ^(data_out ^ data);

endmodule
