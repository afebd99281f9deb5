// Extended Hamming encoder: single error correct, double error detect.
module ulm_secded_enc #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7
) (
    input  logic [DATA_W-1:0]  data,
    output logic [CHECK_W-1:0] check
);

  localparam int HAM_W = CHECK_W - 1;

  typedef logic [HAM_W-1:0][DATA_W-1:0] select_t;

  // data bit j sits at the j-th code position that is not a power of two
  function automatic select_t check_select();
    select_t sel;
    int pos;
    sel = '0;
    pos   = 0;
    for (int j = 0; j < DATA_W; j++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int i = 0; i < HAM_W; i++) sel[i][j] = ((pos >> i) & 1) != 0;
    end
    return sel;
  endfunction

  localparam select_t SELECT = check_select();

  logic [HAM_W-1:0] ham;

  for (genvar i = 0; i < HAM_W; i++) begin : g_ham
    assign ham[i] = ^(data & SELECT[i]);
  end

  assign check = {^{data, ham}, ham};

endmodule
