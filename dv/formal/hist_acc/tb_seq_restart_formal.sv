// Random and directed run of the sequencer's restart-sweep harness.
module tb_seq_restart_formal;
  import ulm_pkg::*;

  localparam int ORBIT_LEN = NUM_SLOTS;
  localparam int PERIOD = NUM_PHASES;
  localparam int NIBBLES = 3;
  localparam longint WATCHDOG = 2_000_000;

  logic               clk;
  logic               bx_strobe;
  logic               bcr;
  logic               ecr;
  logic               nibble_start;
  logic               soft_reset;
  logic               run_enable;
  logic               scan_step;
  logic [STEP_W-1:0]  step_in;
  logic               flush;
  logic               scan_in;
  logic [NUM_MAPS-1:0] tag_held;
  logic [BUNCH_W-1:0] offset_in;
  logic [NSIZE_W-1:0] nibble_in;

  ulm_seq_restart_formal harness (
      .clk         (clk),
      .bx_strobe   (bx_strobe),
      .bcr         (bcr),
      .ecr         (ecr),
      .nibble_start(nibble_start),
      .soft_reset  (soft_reset),
      .run_enable  (run_enable),
      .scan_step   (scan_step),
      .step_in     (step_in),
      .flush       (flush),
      .scan_in     (scan_in),
      .tag_held    (tag_held),
      .offset_in   (offset_in),
      .nibble_in   (nibble_in)
  );

  // STIMULUS
  // The strobe comes every twelve cycles. Most BCRs come on time, some are missing or
  // misplaced. Scan mode is on, and steps and flushes come at random until the directed part.
  // After the random nibbles the BCRs stop, so the flywheel raises an anomaly, and one BCR is
  // sent in the last crossing of the next restart orbit. With bc_offset mod L not 0 its adoption
  // jumps back into the orbit.
  longint cycle;
  int     expect_bunch;
  bit     directed;
  bit     armed;
  bit     sent;

  initial begin
    clk          = 1'b0;
    bx_strobe    = 1'b0;
    bcr          = 1'b0;
    ecr          = 1'b0;
    nibble_start = 1'b0;
    soft_reset   = 1'b0;
    run_enable   = 1'b1;
    scan_step    = 1'b0;
    step_in      = '0;
    flush        = 1'b0;
    scan_in      = 1'b1;
    tag_held     = '0;
    offset_in    = BUNCH_W'($urandom_range(ORBIT_LEN - 1, 1));
    nibble_in    = NSIZE_W'(NSIZE_MIN);
    directed     = 1'b0;
    armed        = 1'b0;
    sent         = 1'b0;
    cycle        = 0;
    expect_bunch = (int'(offset_in) + ORBIT_LEN - 1) % ORBIT_LEN;
    $display("bc_offset %0d, BCR expected at bunch %0d", offset_in, expect_bunch);
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  always @(negedge clk) begin
    bx_strobe = ((cycle % PERIOD) == 0);
    bcr       = 1'b0;
    scan_step = 1'b0;
    ecr       = ($urandom_range(9999, 0) == 0);
    flush     = ($urandom_range(9999, 0) == 0);
    if (!directed && $urandom_range(19999, 0) == 0) begin
      scan_step = 1'b1;
      step_in   = STEP_W'($urandom());
    end
    if ($urandom_range(999, 0) == 0) tag_held = NUM_MAPS'($urandom());
    if (harness.ctx.phase == PHASE_W'(5) && !harness.ctx.xing) begin
      if (!directed) begin
        if (int'(harness.ctx.ctx.bunch) == expect_bunch) bcr = ($urandom_range(99, 0) < 95);
        else bcr = ($urandom_range(999, 0) < 5);
      end else if (armed && !sent && harness.ctx.ctx.run && harness.ctx.ctx.restart &&
                   !harness.ctx.ctx.discard && (int'(harness.ctx.ctx.bunch) == ORBIT_LEN - 1)) begin
        bcr  = 1'b1;
        sent = 1'b1;
        $display("BCR in the last crossing of the restart orbit of tag %0d", harness.ctx.ctx.tag);
      end
    end
  end

  // PHASES OF THE RUN
  int restart_orbits;

  initial restart_orbits = 0;

  always @(posedge clk) begin
    if (harness.ctx.xing && harness.ctx.ctx.run && harness.ctx.ctx.restart &&
        (harness.ctx.ctx.bunch == '0)) begin
      restart_orbits <= restart_orbits + 1;
      if (restart_orbits + 1 == NIBBLES) directed <= 1'b1;
      if (restart_orbits + 1 == NIBBLES + 1) armed <= 1'b1;
      if (sent) begin
        $display("RESULT: PASS tb_seq_restart_formal");
        $finish;
      end
    end
  end

  final $display("restart orbits %0d, directed BCR sent %0d", restart_orbits, sent);

endmodule
