// Extended Hamming decoder with correction of one bit and detection of two.
module ulm_secded_dec #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7
) (
    input  logic [DATA_W-1:0]  data,
    input  logic [CHECK_W-1:0] check,
    output logic [DATA_W-1:0]  data_out,
    output logic               sbe,       // one bit corrected
    output logic               data_fix,  // one data bit corrected
    output logic               dbe        // uncorrectable
);

  localparam int HAM_W = CHECK_W - 1;

  typedef logic [HAM_W-1:0][DATA_W-1:0] select_t;
  typedef logic [DATA_W-1:0][HAM_W-1:0] position_t;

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

  function automatic position_t data_position();
    position_t position;
    int pos;
    pos = 0;
    for (int j = 0; j < DATA_W; j++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      position[j] = HAM_W'(pos);
    end
    return position;
  endfunction

  localparam select_t SELECT = check_select();
  localparam position_t POSITION = data_position();

  // SYNDROME
  logic [HAM_W-1:0] syndrome;
  logic             odd;

  for (genvar i = 0; i < HAM_W; i++) begin : g_syndrome
    assign syndrome[i] = check[i] ^ (^(data & SELECT[i]));
  end

  assign odd = ^{data, check};

  // CORRECTION
  logic [DATA_W-1:0] hit;
  logic              check_bit;

  for (genvar j = 0; j < DATA_W; j++) begin : g_hit
    assign hit[j] = syndrome == POSITION[j];
  end

  // a syndrome of zero or a power of two points at a check bit
  assign check_bit = (syndrome & (syndrome - 1'b1)) == '0;
  assign data_out  = odd ? (data ^ hit) : data;
  assign sbe       = odd && (check_bit || (hit != '0));
  assign data_fix  = odd && (hit != '0);
  assign dbe       = odd ? !(check_bit || (hit != '0)) : (syndrome != '0);

endmodule
