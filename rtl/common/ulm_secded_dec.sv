// Extended Hamming decoder with correction of one bit and detection of two.
module ulm_secded_dec #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7
) (
    input  logic [DATA_W-1:0]  data,
    input  logic [CHECK_W-1:0] check,
    output logic [DATA_W-1:0]  data_out,
    output logic               sbe,      // one bit corrected
    output logic               dbe       // uncorrectable
);

  localparam int HAM_W = CHECK_W - 1;

  function automatic int data_pos(input int j);
    int pos;
    int count;
    pos   = 0;
    count = -1;
    while (count < j) begin
      pos++;
      if ((pos & (pos - 1)) != 0) count++;
    end
    return pos;
  endfunction

  logic [HAM_W-1:0] syndrome;
  logic             odd;

  always_comb begin
    syndrome = check[HAM_W-1:0];
    for (int i = 0; i < HAM_W; i++) begin
      for (int j = 0; j < DATA_W; j++) begin
        if (((data_pos(j) >> i) & 1) != 0) syndrome[i] = syndrome[i] ^ data[j];
      end
    end
  end

  assign odd = ^{data, check};

  // SYNDROME DECODE
  logic in_range;

  always_comb begin
    data_out = data;
    in_range = (syndrome == '0) || ((syndrome & (syndrome - 1'b1)) == '0);
    for (int j = 0; j < DATA_W; j++) begin
      if (odd && (syndrome == HAM_W'(data_pos(j)))) begin
        data_out[j] = ~data[j];
        in_range    = 1'b1;
      end
    end
  end

  assign sbe = odd && in_range;
  assign dbe = (!odd && (syndrome != '0)) || (odd && !in_range);

endmodule
