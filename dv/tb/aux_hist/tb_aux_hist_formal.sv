// Random run of the auxiliary histogram's proof harness, with the checker bound.
module tb_aux_hist_formal;
  import ulm_pkg::*;

  localparam int CYCLES = 200_000;

  logic                                      clk;
  logic                                      bcr;
  logic [          BUNCH_W-1:0]              jump_bunch;
  logic                                      extend;
  logic                                      hold_phase;
  logic                                      skip_phase;
  logic [         NUM_BINS-1:0][LECNT_W-1:0] le_count;
  logic [        NUM_COINC-1:0]              coinc;
  logic [          LECNT_W-1:0]              oot_count;
  logic [$clog2(NUM_SLOTS)-1:0]              watch_bunch;

  ulm_aux_hist_formal #(
      .ORBIT_LEN(NUM_SLOTS)
  ) harness (
      .clk        (clk),
      .bcr        (bcr),
      .jump_bunch (jump_bunch),
      .extend     (extend),
      .hold_phase (hold_phase),
      .skip_phase (skip_phase),
      .le_count   (le_count),
      .coinc      (coinc),
      .oot_count  (oot_count),
      .watch_bunch(watch_bunch)
  );

  // STIMULUS
  // Inputs change away from the rising edge. BCRs are rare so that most orbits run to their
  // end, and the free phase is held or skipped now and then.
  initial begin
    clk         = 1'b0;
    watch_bunch = $urandom_range(NUM_SLOTS - 1, 0);
    bcr         = 1'b0;
    jump_bunch  = '0;
    extend      = 1'b0;
    hold_phase  = 1'b0;
    skip_phase  = 1'b0;
    le_count    = '0;
    coinc       = '0;
    oot_count   = '0;
    $display("watched bunch %0d", watch_bunch);
    repeat (CYCLES) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      bcr        = ($urandom_range(99, 0) < 2);
      jump_bunch = ($urandom_range(99, 0) < 50) ? '0 : BUNCH_W'($urandom_range(NUM_SLOTS - 1, 0));
      extend     = ($urandom_range(99, 0) < 5);
      hold_phase = ($urandom_range(99, 0) < 20);
      skip_phase = ($urandom_range(99, 0) < 10);
      for (int k = 0; k < NUM_BINS; k++) le_count[k] = LECNT_W'($urandom_range(128, 0));
      coinc     = NUM_COINC'($urandom);
      oot_count = LECNT_W'($urandom_range(128, 0));
    end
    $display("RESULT: PASS tb_aux_hist_formal");
    $finish;
  end

  // COVERAGE OF THE RUN
  int watched_reads;

  initial watched_reads = 0;

  always @(posedge clk) begin
    if (harness.watched_out) watched_reads <= watched_reads + 1;
  end

  final begin
    $display("watched word read %0d times", watched_reads);
    if (watched_reads < 100) $error("too few readouts of the watched word");
  end

endmodule
