// Exhaustive check of the mu log pipeline at every nibble size.
module tb_mu_log;
  import ulm_pkg::*;

  localparam int TAG_W = NSIZE_W + ZC_W;
  localparam int WATCHDOG = 100_000;
  localparam real TOLERANCE = 2.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic [NSIZE_W-1:0] in_nsize;
  logic [ZC_W-1:0] in_n0;
  logic [TAG_W-1:0] in_tag;
  logic out_valid;
  logic [MU_W-1:0] out_mu;
  logic [TAG_W-1:0] out_tag;

  int errors = 0;
  int checked = 0;
  int cycles = 0;
  int expected_count = 0;
  real worst = 0.0;
  int worst_n0 = 0;
  int worst_nsize = 0;
  real worst_at[NSIZE_MAX+1];  // per nibble size
  int previous_mu = 0;

  always #1 clk = ~clk;

  ulm_mu_log #(
      .TAG_W(TAG_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_nsize (in_nsize),
      .in_n0    (in_n0),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_mu   (out_mu),
      .out_tag  (out_tag)
  );

  `include "ulm_log_reference.svh"

  // CHECK OUTPUT
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      int  nsize;
      int  n0;
      int  expected;
      real exact;
      real error;
      nsize = int'(out_tag[TAG_W-1-:NSIZE_W]);
      n0 = int'(out_tag[ZC_W-1:0]);
      expected = model_mu(nsize, n0);
      checked++;
      if (int'(out_mu) != expected) begin
        errors++;
        $error("n %0d N0 %0d: mu %0d, formula gives %0d", nsize, n0, out_mu, expected);
      end
      if (n0 == 0) begin
        if (out_mu != MU_SAT) begin
          errors++;
          $error("n %0d N0 0: mu %h, expected saturation", nsize, out_mu);
        end
      end else if (n0 > (1 << nsize)) begin
        if (out_mu != '0) begin
          errors++;
          $error("n %0d N0 %0d: mu %0d, expected 0 above N", nsize, n0, out_mu);
        end
      end else begin
        exact = (real'(nsize) * $ln(2.0) - $ln(real'(n0))) * 4096.0;
        error = real'(out_mu) - exact;
        if (error < 0.0) error = -error;
        if (error > worst_at[nsize]) worst_at[nsize] = error;
        if (error > worst) begin
          worst = error;
          worst_n0 = n0;
          worst_nsize = nsize;
        end
        if (error > TOLERANCE) begin
          errors++;
          $error("n %0d N0 %0d: mu %0d is %f LSB from %f", nsize, n0, out_mu, error, exact);
        end
      end
      if (n0 > 1 && int'(out_mu) > previous_mu) begin
        errors++;
        $error("n %0d N0 %0d: mu %0d rose above %0d", nsize, n0, out_mu, previous_mu);
      end
      previous_mu = int'(out_mu);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "RESULT: FAIL tb_mu_log (watchdog after %0d cycles)", cycles);
  end

  // STIMULUS
  initial begin
    build_reference();
    for (int n = 0; n <= NSIZE_MAX; n++) worst_at[n] = 0.0;
    if (reference[LOG_TABLE_SIZE] != LN2_Q16) begin
      errors++;
      $error("reference table ends at %0d, not %0d", reference[LOG_TABLE_SIZE], LN2_Q16);
    end
    in_valid = 1'b0;
    in_nsize = '0;
    in_n0 = '0;
    in_tag = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    // Scan mode reaches n = 4, and N0 = N + 1 is the first implausible count.
    for (int nsize = NSIZE_SCAN_MIN; nsize <= NSIZE_MAX; nsize++) begin
      for (int n0 = 0; n0 <= (1 << nsize) + 1; n0++) begin
        in_valid <= 1'b1;
        in_nsize <= NSIZE_W'(nsize);
        in_n0 <= ZC_W'(n0);
        in_tag <= {NSIZE_W'(nsize), ZC_W'(n0)};
        expected_count++;
        @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);
    if (checked != expected_count) begin
      errors++;
      $error("%0d results for %0d inputs", checked, expected_count);
    end
    for (int n = NSIZE_SCAN_MIN; n <= NSIZE_MAX; n++) begin
      $display("n %2d: worst log error %f LSB over N0 1 to %0d", n, worst_at[n], 1 << n);
    end
    $display("worst log error %f LSB at N0 %0d, n %0d (%0d values)", worst, worst_n0, worst_nsize,
             checked);
    if (errors == 0) $display("RESULT: PASS tb_mu_log");
    else $display("RESULT: FAIL tb_mu_log (%0d errors)", errors);
    $finish;
  end

endmodule
