  // FAULT INJECTION
  localparam int HIST_ROWS = 2 * TB_NUM_SLOTS / 256;
  localparam int HIST_ROW_WORDS = 256;

  bit flip_pending;
  int unsigned flip_bank;
  int unsigned flip_address;
  int unsigned flip_bit;
  int unsigned coef_copy;
  int unsigned coef_word;
  int unsigned coef_bit;
  bit coef_pending;
  int unsigned flips_done;

`ifndef ULM_TB_NO_FAULTS
  for (genvar row = 0; row < HIST_ROWS; row++) begin : g_hist_flip
    always @(negedge clk) begin
      if (flip_pending && flip_address / HIST_ROW_WORDS == row) begin
        case (flip_bank)
          0: `ULM_HIST_CORE(`ULM_HIST_BANK0, row).flip(flip_address % HIST_ROW_WORDS, flip_bit);
          1: `ULM_HIST_CORE(`ULM_HIST_BANK1, row).flip(flip_address % HIST_ROW_WORDS, flip_bit);
          2: `ULM_HIST_CORE(`ULM_HIST_BANK2, row).flip(flip_address % HIST_ROW_WORDS, flip_bit);
          default: `ULM_HIST_CORE(`ULM_HIST_BANK3, row).flip(flip_address % HIST_ROW_WORDS, flip_bit);
        endcase
      end
    end
  end

  always @(negedge clk) begin
    if (coef_pending) begin
      case (coef_copy)
        0: `ULM_COEF_CORE(`ULM_COEF_COPY0).flip(coef_word, coef_bit);
        1: `ULM_COEF_CORE(`ULM_COEF_COPY1).flip(coef_word, coef_bit);
        default: `ULM_COEF_CORE(`ULM_COEF_COPY2).flip(coef_word, coef_bit);
      endcase
    end
  end
`endif

  // AFTERGLOW CLASS RAM
  localparam int CLASS_ROWS = (TB_NUM_SLOTS + 255) / 256;
  localparam int CLASS_MACRO_W = 128;

  bit class_pending;
  int unsigned class_address;
  int unsigned class_bit;

`ifndef ULM_TB_NO_FAULTS
  for (genvar row = 0; row < CLASS_ROWS; row++) begin : g_class_flip
    always @(negedge clk) begin
      if (class_pending && class_address / 256 == row) `ULM_AG_CLASS_CORE(row).flip(8'(class_address % 256), 7'(class_bit));
    end
  end
`endif

  function automatic bit faults_compiled();
`ifdef ULM_TB_NO_FAULTS
    return 0;
`else
    return 1;
`endif
  endfunction

  // Histogram word of a bunch and port: bank port/2, address {bunch, port[0]}
  task automatic hist_flip(int unsigned bunch, int unsigned port, int unsigned bit_index);
    /*verilator no_inline_task*/
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    flip_bank = port / 2;
    flip_address = 2 * bunch + port % 2;
    flip_bit = bit_index;
    flip_pending = 1;
    @(negedge clk);
    @(posedge clk);
    flip_pending = 0;
    flips_done++;
  endtask

  task automatic coef_flip(int unsigned copy, int unsigned word, int unsigned bit_index);
    /*verilator no_inline_task*/
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    coef_copy = copy;
    coef_word = word;
    coef_bit = bit_index;
    coef_pending = 1;
    @(negedge clk);
    @(posedge clk);
    coef_pending = 0;
    flips_done++;
  endtask

  // DELAY LINES
  localparam int LINE_WORDS = 64;
  localparam int LINE_MACRO_W = 256;

  function automatic logic [LINE_MACRO_W-1:0] line_peek(int unsigned port, int unsigned address);
`ifdef ULM_TB_NO_FAULTS
    return 'x;
`else
    case (port)
      0: return `ULM_LINE_CORE(`ULM_PORT_LINE(0)).peek(6'(address));
      1: return `ULM_LINE_CORE(`ULM_PORT_LINE(1)).peek(6'(address));
      2: return `ULM_LINE_CORE(`ULM_PORT_LINE(2)).peek(6'(address));
      3: return `ULM_LINE_CORE(`ULM_PORT_LINE(3)).peek(6'(address));
      4: return `ULM_LINE_CORE(`ULM_PORT_LINE(4)).peek(6'(address));
      5: return `ULM_LINE_CORE(`ULM_PORT_LINE(5)).peek(6'(address));
      6: return `ULM_LINE_CORE(`ULM_PORT_LINE(6)).peek(6'(address));
      default: return `ULM_LINE_CORE(`ULM_PORT_LINE(7)).peek(6'(address));
    endcase
`endif
  endfunction

  // Same bit in every word of the line, at once
  task automatic line_flip_all(int unsigned port, int unsigned bit_index);
    /*verilator no_inline_task*/
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
`ifndef ULM_TB_NO_FAULTS
    for (int address = 0; address < LINE_WORDS; address++) begin
      case (port)
        0: `ULM_LINE_CORE(`ULM_PORT_LINE(0)).flip(6'(address), 8'(bit_index));
        1: `ULM_LINE_CORE(`ULM_PORT_LINE(1)).flip(6'(address), 8'(bit_index));
        2: `ULM_LINE_CORE(`ULM_PORT_LINE(2)).flip(6'(address), 8'(bit_index));
        3: `ULM_LINE_CORE(`ULM_PORT_LINE(3)).flip(6'(address), 8'(bit_index));
        4: `ULM_LINE_CORE(`ULM_PORT_LINE(4)).flip(6'(address), 8'(bit_index));
        5: `ULM_LINE_CORE(`ULM_PORT_LINE(5)).flip(6'(address), 8'(bit_index));
        6: `ULM_LINE_CORE(`ULM_PORT_LINE(6)).flip(6'(address), 8'(bit_index));
        default: `ULM_LINE_CORE(`ULM_PORT_LINE(7)).flip(6'(address), 8'(bit_index));
      endcase
    end
`endif
    flips_done++;
  endtask

  // Class word of a bunch below 256, which macro row 0 holds in every build
  function automatic logic [CLASS_MACRO_W-1:0] class_peek(int unsigned bunch);
`ifdef ULM_TB_NO_FAULTS
    return 'x;
`else
    return `ULM_AG_CLASS_CORE(0).peek(8'(bunch));
`endif
  endfunction

  task automatic class_flip(int unsigned bunch, int unsigned bit_index);
    /*verilator no_inline_task*/
    if (!faults_compiled()) begin
      test_errors++;
      $error("fault injection is not compiled in this build");
      return;
    end
    class_address = bunch;
    class_bit = bit_index;
    class_pending = 1;
    @(negedge clk);
    @(posedge clk);
    class_pending = 0;
    flips_done++;
  endtask
