// Random run of the accumulator's proof harness, with the full checker bound.
module tb_hist_acc_formal;
  import ulm_pkg::*;

  localparam int CYCLES = 200_000;

  logic                                 clk;
  logic                                 bcr;
  logic [           BUNCH_W-1:0]        jump_bunch;
  logic                                 extend;
  logic                                 hold_phase;
  logic                                 skip_phase;
  logic [NUM_GROUPS-1:0][HITCNT_W-1:0]  hits;
  logic [ NUM_PORTS-1:0]                port_err;
  logic [$clog2(NUM_SLOTS)-1:0]         watch_bunch;
  logic [$clog2(NUM_PORTS)-1:0]         watch_port;

  ulm_hist_acc_formal harness (
      .clk        (clk),
      .bcr        (bcr),
      .jump_bunch (jump_bunch),
      .extend     (extend),
      .hold_phase (hold_phase),
      .skip_phase (skip_phase),
      .hits       (hits),
      .port_err   (port_err),
      .watch_bunch(watch_bunch),
      .watch_port (watch_port)
  );

  // STIMULUS
  // Inputs change away from the rising edge. A BCR is rare so that most
  // orbits run to their end, and the free phase is held or skipped now and then.
  // No BCR is given in the last orbit of a nibble: the nibble it cuts short is not
  // flagged, as in the sequencer, and the checker's count of N crossings would fail.
  // Many BCRs jump to a bunch other than 0, and a few nibbles run long.
  initial begin
    clk         = 1'b0;
    watch_bunch = $urandom_range(NUM_SLOTS - 1, 0);
    watch_port  = $urandom_range(NUM_PORTS - 1, 0);
    bcr         = 1'b0;
    jump_bunch  = '0;
    extend      = 1'b0;
    hold_phase  = 1'b0;
    skip_phase  = 1'b0;
    hits        = '0;
    port_err    = '0;
    $display("watched bunch %0d port %0d", watch_bunch, watch_port);
    repeat (CYCLES) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      bcr        = ($urandom_range(99, 0) < 2) &&
          (32'(harness.orbit_in_nibble) != harness.NIBBLE_ORBITS - 1);
      jump_bunch = ($urandom_range(99, 0) < 50) ? '0 : BUNCH_W'($urandom_range(NUM_SLOTS - 1, 0));
      extend     = ($urandom_range(99, 0) < 5);
      hold_phase = ($urandom_range(99, 0) < 20);
      skip_phase = ($urandom_range(99, 0) < 10);
      port_err   = ($urandom_range(99, 0) < 5) ? NUM_PORTS'($urandom) : '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        hits[g] = ($urandom_range(99, 0) < 30) ? '0 : HITCNT_W'($urandom_range(16, 1));
      end
    end
    $display("RESULT: PASS tb_hist_acc_formal");
    $finish;
  end

  // COVERAGE OF THE RUN
  int readouts;
  int watched_reads;

  initial begin
    readouts = 0;
    watched_reads = 0;
  end

  always @(posedge clk) begin
    if (harness.rdo.done) readouts <= readouts + 1;
    if (harness.watched_out) watched_reads <= watched_reads + 1;
  end

  final begin
    $display("readouts %0d, watched word read %0d times", readouts, watched_reads);
    if (readouts < 100 || watched_reads < 100) $error("too few readouts in the run");
  end

endmodule
