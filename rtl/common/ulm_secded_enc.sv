// Extended Hamming encoder: single error correct, double error detect.
module ulm_secded_enc #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7
) (
    input  logic [DATA_W-1:0]  data,
    output logic [CHECK_W-1:0] check
);

  localparam int HAM_W = CHECK_W - 1;

  // code position of data bit j: the j-th position that is not a power of two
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

  logic [HAM_W-1:0] ham;

  always_comb begin
    ham = '0;
    for (int i = 0; i < HAM_W; i++) begin
      for (int j = 0; j < DATA_W; j++) begin
        if (((data_pos(j) >> i) & 1) != 0) ham[i] = ham[i] ^ data[j];
      end
    end
  end

  assign check = {^{data, ham}, ham};

endmodule
