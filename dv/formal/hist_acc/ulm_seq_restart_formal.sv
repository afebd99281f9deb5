// Proof harness for the restart sweeps that the orbit sequencer gives the accumulator.
module ulm_seq_restart_formal
  import ulm_pkg::*;
#(
    parameter int ORBIT_LEN = NUM_SLOTS,
    parameter bit ANY_OFFSET = 1'b1  // 0: bc_offset mod L is 0
) (
    input logic               clk,
    input logic               bx_strobe,
    input logic               bcr,
    input logic               ecr,
    input logic               nibble_start,
    input logic               soft_reset,
    input logic               run_enable,
    input logic               scan_step,
    input logic [STEP_W-1:0]  step_in,
    input logic               flush,
    input logic               scan_in,       // sampled during reset
    input logic [NUM_MAPS-1:0] tag_held,     // free, any mix of held tags in any cycle
    input logic [BUNCH_W-1:0] offset_in,     // sampled during reset
    input logic [NSIZE_W-1:0] nibble_in      // sampled during reset
);

  // RESET
  logic [1:0] reset_count = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end

  assign rst_n = (reset_count == 2'd3);

  // CONFIGURATION
  // Held from reset on, as the register file holds it during a run.
  logic [BUNCH_W-1:0] bc_offset;
  logic [NSIZE_W-1:0] nibble_size;
  logic               scan_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bc_offset   <= offset_in;
      nibble_size <= nibble_in;
      scan_mode   <= scan_in;
    end
  end

  ulm_fast_if fast ();
  ulm_cfg_if cfg ();
  ulm_ctx_if ctx ();
  ulm_err_if err ();
  ulm_stat_if stat ();

  always_comb begin
    fast.bcr            = bcr;
    fast.ecr            = ecr;
    fast.nibble_start   = nibble_start;
    fast.soft_reset     = soft_reset;
    fast.scan_step      = scan_step;
    fast.step           = step_in;
    fast.flush          = flush;
    cfg.cfg             = '0;
    cfg.cfg.orbit_len   = LEN_W'(ORBIT_LEN);
    cfg.cfg.bc_offset   = bc_offset;
    cfg.cfg.nibble_size = nibble_size;
    cfg.cfg.scan_mode   = scan_mode;
    cfg.ctrl            = '0;
    cfg.ctrl.run_enable = run_enable;
  end

  ulm_orbit_seq dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .bx_strobe(bx_strobe),
      .tag_held (tag_held),
      .fast     (fast),
      .cfg      (cfg),
      .ctx      (ctx),
      .err      (err),
      .stat     (stat)
  );

  // PREVIOUS CROSSING
  ulm_ctx_t               prev;
  logic                   prev_valid;
  logic     [PHASE_W-1:0] prev_phase;
  logic                   prev_locked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
    end else if (ctx.xing) begin
      prev_valid <= 1'b1;
      prev       <= ctx.ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) prev_locked <= 1'b0;
    else prev_locked <= stat.seq_locked;
    prev_phase <= ctx.phase;
  end

  // PROPERTIES
  // The accumulator reads a word once per nibble only if every restart orbit of a run
  // is one sweep of bunches 0 to L-1 in consecutive crossings.
  logic sweep_on;  // the last crossing was a restart crossing short of the orbit end
  logic sweep_mid;  // this crossing is a restart crossing past bunch 0

  assign sweep_on  = prev_valid && prev.run && prev.restart && (32'(prev.bunch) != ORBIT_LEN - 1);
  assign sweep_mid = ctx.ctx.run && ctx.ctx.restart && (ctx.ctx.bunch != '0);

  always_comb begin
    if (rst_n) begin
      assume (nibble_size >= NSIZE_W'(scan_mode ? NSIZE_SCAN_MIN : NSIZE_MIN) &&
              nibble_size <= NSIZE_W'(NSIZE_MAX));
      if (!ANY_OFFSET) assume (32'(bc_offset) % ORBIT_LEN == 0);
    end
  end

`ifdef ULM_SEQ_STEADY
  // Only to reach the failure sooner: a strobe every twelve cycles, the run enabled and
  // no command but BCR.
  logic [3:0] strobe_count = '0;

  always_ff @(posedge clk) begin
    strobe_count <= (strobe_count == 4'(NUM_PHASES - 1)) ? '0 : strobe_count + 4'd1;
  end

  always_comb begin
    assume (bx_strobe == (strobe_count == '0));
    assume (run_enable && !ecr && !nibble_start && !soft_reset && !scan_step);
  end
`endif

  // Deferred checks in their own cycle, as in the accumulator harness
  always_comb begin
    if (rst_n) begin
      assert final (32'(ctx.ctx.bunch) < ORBIT_LEN);
      if (ctx.xing && sweep_on)
        assert final (ctx.ctx.run && ctx.ctx.restart && (ctx.ctx.discard == prev.discard) &&
                (ctx.ctx.bunch == prev.bunch + BUNCH_W'(1)));
      if (ctx.xing && sweep_mid)
        assert final (prev_valid && prev.run && prev.restart && (prev.discard == ctx.ctx.discard) &&
                (prev.bunch == ctx.ctx.bunch - BUNCH_W'(1)));
      if (ctx.soft_reset) assert final (ctx.xing);
      assert final (ctx.xing == (stat.seq_locked && (ctx.phase == '0)));
      if (!stat.seq_locked) assert final (ctx.phase == '0);
    end
    if (rst_n && prev_locked) begin
      if (prev_phase <= PHASE_W'(FREE_PHASE - 2))
        assert final (ctx.phase == prev_phase + PHASE_W'(1));
        else assert final ((ctx.phase == '0) || (ctx.phase == PHASE_W'(FREE_PHASE)));
    end
  end

`ifndef FORMAL
  // CONCURRENT FORM FOR THE SIMULATOR
  a_bunch_in_orbit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ctx.ctx.bunch) < ORBIT_LEN);

  a_sweep_runs_to_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx.xing && sweep_on |-> ctx.ctx.run && ctx.ctx.restart &&
      (ctx.ctx.discard == prev.discard) && (ctx.ctx.bunch == prev.bunch + BUNCH_W'(1)));

  a_sweep_starts_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx.xing && sweep_mid |-> prev_valid && prev.run && prev.restart &&
      (prev.discard == ctx.ctx.discard) && (prev.bunch == ctx.ctx.bunch - BUNCH_W'(1)));

  a_soft_reset_with_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) ctx.soft_reset |-> ctx.xing);

  a_crossing_at_phase_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx.xing == (stat.seq_locked && (ctx.phase == '0)));

  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat.seq_locked && (ctx.phase <= PHASE_W'(FREE_PHASE - 2)) |=>
      ctx.phase == $past(
      ctx.phase
  ) + PHASE_W'(1));

  a_phase_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat.seq_locked && (ctx.phase > PHASE_W'(FREE_PHASE - 2)) |=>
      (ctx.phase == '0) || (ctx.phase == PHASE_W'(FREE_PHASE)));
`endif

  // INDUCTION INVARIANTS
  // The phase stays in range, the offset division keeps its partial remainder, the
  // crossing plan follows the counters outside the first cycle of a crossing, and the
  // previous context equals the counters until the crossing ends.
  localparam int MOD_STEPS = BUNCH_W / 2;

  logic settled;  // the plan register has followed the counters once since reset

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      assert final (dut.u_phase.state_q.phase <= PHASE_W'(FREE_PHASE));
      if (!dut.u_phase.state_q.locked) assert final (dut.u_phase.state_q.phase == '0);
      assert final (dut.geom_q.orbit_len == LEN_W'(ORBIT_LEN));
      assert final (dut.mod_q.len == LEN_W'(ORBIT_LEN));
      assert final (32'(dut.mod_q.left) <= MOD_STEPS);
      assert final (32'(dut.mod_q.rem) == 32'(dut.mod_q.offset >> (2 * dut.mod_q.left)) % ORBIT_LEN);
      assert final (dut.mod_q.bits == (dut.mod_q.offset << (2 * (MOD_STEPS - 32'(dut.mod_q.left)))));
      assert final (32'(dut.mod_q.result) < ORBIT_LEN);
      if (!ANY_OFFSET) assert final (dut.mod_q.result == '0);
      if (dut.pend_q.first_cross) assert final (!dut.count_q.run);
      if (!prev_valid) assert final (!dut.count_q.run && (dut.pend_q.first_cross || ctx.xing));
      if (settled && !ctx.xing) begin
        assert final (dut.plan_q.bunch_inc == dut.count_q.bunch + BUNCH_W'(1));
        assert final (dut.plan_q.orbit_last == (32'(dut.count_q.bunch) + 1 >= ORBIT_LEN));
      end
      if (prev_valid && !ctx.xing)
        assert final ((prev.bunch == dut.count_q.bunch) && (prev.restart == dut.count_q.restart) &&
                (prev.discard == dut.count_q.discard) && (prev.run == dut.count_q.run));
    end
  end

  // REACHED STATES
  logic restart_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) restart_seen <= 1'b0;
    else if (ctx.xing && ctx.ctx.run && ctx.ctx.restart && (32'(ctx.ctx.bunch) == ORBIT_LEN - 1))
      restart_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) cover (ctx.xing && restart_seen && ctx.ctx.run && !ctx.ctx.restart);
  end

endmodule
