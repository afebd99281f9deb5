// One-port RAM with a self-test port, built from flip-flops or tiled macros.
module ulm_sram_sp #(
    parameter int WORDS = 64,
    parameter int BITS  = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ce,
    input  logic                                   we,
    input  logic               [$clog2(WORDS)-1:0] addr,
    input  logic               [         BITS-1:0] wdata,
    output logic               [         BITS-1:0] rdata,     // one cycle after a read
    input  ulm_pkg::ulm_bist_t                     bist,
    output logic                                   bist_fail
);
  import ulm_pkg::*;

  localparam int ADDR_W = $clog2(WORDS);

  // MACRO CHOICE
  localparam bit USE_FF = (WORDS * BITS) <= 4096;
  // Words wider than 128 bits take the 64-word macro when the RAM is that shallow, else the 256-word one.
  localparam int KIND = (BITS <= 32) ? 0 : (BITS <= 39) ? 1 : (BITS <= 128) ? 2 : (WORDS <= 64) ? 3 : 4;
  localparam int MACRO_DEPTH = (KIND == 0) ? 256 : (KIND == 1) ? 2048 : (KIND == 2) ? 256 :
      (KIND == 3) ? 64 : 256;
  localparam int MACRO_WIDTH = (KIND == 0) ? 32 : (KIND == 1) ? 39 : (KIND == 2) ? 128 : 256;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (BITS + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // SELF-TEST MUX
  logic              ram_ce;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [  BITS-1:0] ram_wdata;
  logic              bist_in_range;

  assign bist_in_range = 32'(bist.addr) < WORDS;

  always_comb begin
    if (bist.active) begin
      ram_ce    = bist.ce && bist_in_range;
      ram_we    = bist.we;
      ram_addr  = ADDR_W'(bist.addr);
      ram_wdata = {BITS{bist.data}};
    end else begin
      ram_ce    = ce;
      ram_we    = we;
      ram_addr  = addr;
      ram_wdata = wdata;
    end
  end

  // SELF-TEST CHECK
  logic read_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done <= 1'b0;
      bist_fail <= 1'b0;
    end else begin
      read_done <= bist.active && ram_ce && !ram_we;
      if (bist.clear) bist_fail <= 1'b0;
      else if (bist.active && bist.check && read_done && (rdata != {BITS{bist.expect_bit}}))
        bist_fail <= 1'b1;
    end
  end

  if (USE_FF) begin : g_ff
    // FLIP-FLOP ARRAY
    logic [BITS-1:0] mem[WORDS];
    logic in_range;

    // an address past a depth that is not a power of two is dropped
    assign in_range = 32'(ram_addr) < WORDS;

    always_ff @(posedge clk) begin
      if (ram_ce && in_range) begin
        if (ram_we) mem[ram_addr] <= ram_wdata;
        else rdata <= mem[ram_addr];
      end
    end
  end else begin : g_macro
    // MACRO TILES
    logic [ROW_W-1:0] row_sel;
    logic [MACRO_AW-1:0] macro_addr;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata[ROWS];

    if (ROWS > 1) begin : g_rows
      assign row_sel = ram_addr[ADDR_W-1:ADDR_W-ROW_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    assign macro_addr = MACRO_AW'(ram_addr);
    assign wide_wdata = (COLS * MACRO_WIDTH)'(ram_wdata);

    // The write enable is gated per row like the enable, so every macro pin hangs on a gate of
    // its own and the shared write enable, which also feeds the read tracking, stays lightly loaded.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_hit;
      logic row_ce;
      logic row_we;

      assign row_hit = (row_sel == ROW_W'(r));
      assign row_ce  = ram_ce && row_hit;
      assign row_we  = ram_we && row_hit;

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == 0) begin : g_k0
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_k1
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 2) begin : g_k2
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 3) begin : g_k3
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_k4
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    if (ROWS > 1) begin : g_mux
      // The read row is triplicated, because a flipped row would return another macro's word with
      // good check bits.
      logic [ROW_W-1:0] row_q;
      /* verilator lint_off UNUSEDSIGNAL */
      logic row_mismatch;  // repaired by the refresh
      /* verilator lint_on UNUSEDSIGNAL */

      ulm_tmr_reg #(
          .WIDTH(ROW_W)
      ) u_row (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (ram_ce && !ram_we),
          .wdata   (row_sel),
          .q       (row_q),
          .mismatch(row_mismatch)
      );

      assign rdata = row_rdata[row_q][BITS-1:0];
    end else begin : g_single
      assign rdata = row_rdata[0][BITS-1:0];
    end
  end

endmodule
