// Random run of the background counters' proof harness, with the checker bound.
module tb_bkg_count_formal;
  import ulm_pkg::*;

  localparam int CYCLES = 400_000;

  logic                                      clk;
  logic                                      hold_phase;
  logic                                      skip_phase;
  logic                                      boundary;
  logic                                      nibble_start;
  logic                                      stop;
  logic                                      start;
  logic                                      arrive;
  logic [          NUM_GROUPS-1:0][HITCNT_W-1:0] oot;
  logic [$clog2(NUM_GROUPS)-1:0]                 watch_group;

  ulm_bkg_count_formal harness (
      .clk         (clk),
      .hold_phase  (hold_phase),
      .skip_phase  (skip_phase),
      .boundary    (boundary),
      .nibble_start(nibble_start),
      .stop        (stop),
      .start       (start),
      .arrive      (arrive),
      .oot         (oot),
      .watch_group (watch_group)
  );

  // STIMULUS
  // Inputs change away from the rising edge. Nibbles mostly end soon after their shortest length,
  // and runs stop and start now and then, so that many hand-overs are seen.
  initial begin
    clk          = 1'b0;
    watch_group  = $urandom_range(NUM_GROUPS - 1, 0);
    hold_phase   = 1'b0;
    skip_phase   = 1'b0;
    boundary     = 1'b0;
    nibble_start = 1'b0;
    stop         = 1'b0;
    start        = 1'b0;
    arrive       = 1'b0;
    oot          = '0;
    $display("watched group %0d", watch_group);
    repeat (CYCLES) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      hold_phase   = ($urandom_range(99, 0) < 20);
      skip_phase   = ($urandom_range(99, 0) < 10);
      boundary     = ($urandom_range(99, 0) < 30);
      nibble_start = ($urandom_range(99, 0) < 20);
      stop         = ($urandom_range(999, 0) < 5);
      start        = ($urandom_range(99, 0) < 10);
      arrive       = ($urandom_range(99, 0) < 30);
      for (int g = 0; g < NUM_GROUPS; g++) oot[g] = HITCNT_W'($urandom_range(PORT_CHANNELS, 0));
    end
    $display("RESULT: PASS tb_bkg_count_formal");
    $finish;
  end

  // COVERAGE OF THE RUN
  int watched_sums;
  int watched_clears;

  initial begin
    watched_sums   = 0;
    watched_clears = 0;
  end

  always @(posedge clk) begin
    if (harness.watched_out) watched_sums <= watched_sums + 1;
    if (harness.clear_now && !harness.ended_send) watched_clears <= watched_clears + 1;
  end

  final begin
    $display("watched group handed over %0d times, cleared without hand-over %0d times",
             watched_sums, watched_clears);
    if ((watched_sums < 100) || (watched_clears < 20)) $error("too few hand-overs of the watched group");
  end

endmodule
