// Self-checking test of the shared SECDED codec, triplicated register and RAM wrapper.
`timescale 1ns / 1ps
module tb_common;
  import ulm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int cycles = 0;

  always #1 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 200000) $fatal(1, "watchdog: test did not finish");
  end

  // SECDED 32+7
  logic [31:0] data32;
  logic [6:0] check32;
  logic [31:0] flip32;
  logic [6:0] flipc32;
  logic [31:0] out32;
  logic sbe32, dbe32;
  logic fix32;

  ulm_secded_enc #(.DATA_W(32), .CHECK_W(7)) u_enc32 (
      .data (data32),
      .check(check32)
  );

  ulm_secded_dec #(.DATA_W(32), .CHECK_W(7)) u_dec32 (
      .data    (data32 ^ flip32),
      .check   (check32 ^ flipc32),
      .data_out(out32),
      .sbe     (sbe32),
      .data_fix(fix32),
      .dbe     (dbe32)
  );

  // SECDED 120+8
  logic [119:0] data120;
  logic [7:0] check120;
  logic [119:0] flip120;
  logic [7:0] flipc120;
  logic [119:0] out120;
  logic sbe120, dbe120;
  logic fix120;

  ulm_secded_enc #(.DATA_W(120), .CHECK_W(8)) u_enc120 (
      .data (data120),
      .check(check120)
  );

  ulm_secded_dec #(.DATA_W(120), .CHECK_W(8)) u_dec120 (
      .data    (data120 ^ flip120),
      .check   (check120 ^ flipc120),
      .data_out(out120),
      .sbe     (sbe120),
      .data_fix(fix120),
      .dbe     (dbe120)
  );

  // TRIPLICATED REGISTER
  logic tmr_we;
  logic [7:0] tmr_wdata;
  logic [7:0] tmr_q;
  logic tmr_mismatch;

  ulm_tmr_reg #(.WIDTH(8), .RESET(8'h5A)) u_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (tmr_we),
      .wdata   (tmr_wdata),
      .q       (tmr_q),
      .mismatch(tmr_mismatch)
  );

  // RAM WRAPPERS
  ulm_bist_t bist;
  logic ram_ce, ram_we;
  logic [12:0] ram_addr;
  logic [127:0] ram_wdata;
  logic [127:0] big_q;
  logic [31:0] small_q;
  logic big_fail, small_fail;

  ulm_sram_sp #(.WORDS(1024), .BITS(128)) u_big (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (ram_ce),
      .we       (ram_we),
      .addr     (ram_addr[9:0]),
      .wdata    (ram_wdata),
      .rdata    (big_q),
      .bist     (bist),
      .bist_fail(big_fail)
  );

  ulm_sram_sp #(.WORDS(100), .BITS(32)) u_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (ram_ce && ram_addr < 13'd100),
      .we       (ram_we),
      .addr     (ram_addr[6:0]),
      .wdata    (ram_wdata[31:0]),
      .rdata    (small_q),
      .bist     (bist),
      .bist_fail(small_fail)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic ram_access(input bit write, input int addr, input logic [127:0] value);
    @(negedge clk);
    ram_ce = 1'b1;
    ram_we = write;
    ram_addr = 13'(addr);
    ram_wdata = value;
    @(negedge clk);
    ram_ce = 1'b0;
  endtask

  task automatic bist_op(input bit write, input int addr, input bit value);
    @(negedge clk);
    bist.ce = 1'b1;
    bist.we = write;
    bist.addr = BIST_ADDR_W'(addr);
    bist.data = value;
    bist.check = 1'b0;
    @(negedge clk);
    bist.ce = 1'b0;
    bist.check = !write;
    bist.expect_bit = value;
  endtask

  initial begin
    logic [127:0] model[1024];
    logic [31:0] small_model[100];

    flip32 = '0;
    flipc32 = '0;
    flip120 = '0;
    flipc120 = '0;
    bist = '0;
    ram_ce = 1'b0;
    ram_we = 1'b0;
    tmr_we = 1'b0;
    tmr_wdata = '0;

    // CODEC: every single flip corrected, random double flips detected
    for (int trial = 0; trial < 40; trial++) begin
      data32 = $urandom;
      data120 = {$urandom, $urandom, $urandom, $urandom};
      flip32 = '0;
      flipc32 = '0;
      flip120 = '0;
      flipc120 = '0;
      #0.1;
      check(!sbe32 && !dbe32 && out32 == data32, "32: clean word flagged");
      check(!sbe120 && !dbe120 && out120 == data120, "120: clean word flagged");
      check(!fix32 && !fix120, "clean word with a data fix");
      for (int position = 0; position < 39; position++) begin
        flip32 = '0;
        flipc32 = '0;
        if (position < 32) flip32[position] = 1'b1;
        else flipc32[position-32] = 1'b1;
        #0.1;
        check(sbe32 && !dbe32 && out32 == data32, $sformatf("32: single flip %0d", position));
        check(fix32 == (position < 32), $sformatf("32: data fix flag at flip %0d", position));
      end
      for (int position = 0; position < 128; position++) begin
        flip120 = '0;
        flipc120 = '0;
        if (position < 120) flip120[position] = 1'b1;
        else flipc120[position-120] = 1'b1;
        #0.1;
        check(sbe120 && !dbe120 && out120 == data120, $sformatf("120: single flip %0d", position));
        check(fix120 == (position < 120), $sformatf("120: data fix flag at flip %0d", position));
      end
      for (int pair = 0; pair < 50; pair++) begin
        int first, second;
        logic [127:0] pattern;
        first = $urandom_range(127);
        do second = $urandom_range(127); while (second == first);
        pattern = '0;
        pattern[first] = 1'b1;
        pattern[second] = 1'b1;
        {flipc120, flip120} = pattern;
        {flipc32, flip32} = pattern[38:0];
        if (first > 38 || second > 38) {flipc32, flip32} = '0;
        #0.1;
        check(dbe120 && !sbe120, $sformatf("120: double flip %0d %0d", first, second));
        if (first <= 38 && second <= 38)
          check(dbe32 && !sbe32, $sformatf("32: double flip %0d %0d", first, second));
      end
    end

    // RESET
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(tmr_q == 8'h5A && !tmr_mismatch, "tmr: reset value");

    // TRIPLICATED REGISTER: a flipped copy is outvoted and repaired
    tmr_we = 1'b1;
    tmr_wdata = 8'hC3;
    @(negedge clk);
    tmr_we = 1'b0;
    check(tmr_q == 8'hC3, "tmr: write");
    u_tmr.g_copy[1].u_copy.state = 8'h00;
    #0.1;
    check(tmr_q == 8'hC3 && tmr_mismatch, "tmr: flipped copy outvoted");
    @(negedge clk);
    check(tmr_q == 8'hC3 && !tmr_mismatch, "tmr: flipped copy repaired");

    // RAM WRAPPERS: random traffic against a model
    for (int i = 0; i < 1024; i++) begin
      model[i] = {$urandom, $urandom, $urandom, $urandom};
      ram_access(1'b1, i, model[i]);
      if (i < 100) small_model[i] = model[i][31:0];
    end
    for (int i = 0; i < 2000; i++) begin
      int addr;
      addr = $urandom_range(1023);
      if ($urandom_range(1)) begin
        model[addr] = {$urandom, $urandom, $urandom, $urandom};
        if (addr < 100) small_model[addr] = model[addr][31:0];
        ram_access(1'b1, addr, model[addr]);
      end else begin
        ram_access(1'b0, addr, '0);
        check(big_q == model[addr], $sformatf("ram: macro word %0d", addr));
        if (addr < 100) check(small_q == small_model[addr], $sformatf("ram: flop word %0d", addr));
      end
    end

    // SELF-TEST PORT: zero everything, read back, then catch a flipped bit
    bist.active = 1'b1;
    for (int i = 0; i < 1024; i++) bist_op(1'b1, i, 1'b0);
    for (int i = 0; i < 1024; i++) bist_op(1'b0, i, 1'b0);
    @(negedge clk);
    check(!big_fail && !small_fail, "bist: clean pass flagged");
    u_big.g_macro.g_row[2].g_col[0].g_k2.u_macro.u_core.flip(5, 77);
    bist_op(1'b0, 512 + 5, 1'b0);
    @(negedge clk);
    check(big_fail && !small_fail, "bist: flipped bit not caught");
    bist.clear = 1'b1;
    @(negedge clk);
    bist.clear = 1'b0;
    check(!big_fail, "bist: clear");

    if (errors == 0) $display("RESULT: PASS tb_common");
    else $display("RESULT: FAIL tb_common (%0d errors)", errors);
    $finish;
  end

endmodule
