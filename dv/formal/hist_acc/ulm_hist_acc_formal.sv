// Proof harness for the read-and-restart of the histogram accumulator at eight slots.
module ulm_hist_acc_formal
  import ulm_pkg::*;
#(
    parameter int ORBIT_LEN = 2,
    parameter int NIBBLE_ORBITS = 2,
    parameter int IN_PHASE = 4
) (
    input logic                                       clk,
    input logic                                       bcr,          // adopt a BCR at this crossing
    input logic                                       hold_phase,   // stretch the free phase
    input logic                                       skip_phase,   // leave out the free phase
    input logic [       NUM_GROUPS-1:0][HITCNT_W-1:0] hits,
    input logic [        NUM_PORTS-1:0]               port_err,
    input logic [$clog2(NUM_SLOTS)-1:0]               watch_bunch,  // sampled during reset
    input logic [$clog2(NUM_PORTS)-1:0]               watch_port
);

  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int ORBIT_W = $clog2(NIBBLE_ORBITS + 1);
  localparam int READS_W = 4;

  // RESET
  logic [1:0] reset_count = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end

  assign rst_n = (reset_count == 2'd3);

  // PHASE
  logic [PHASE_W-1:0] phase;
  logic               xing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_W'(FREE_PHASE);
    end else if (phase == PHASE_W'(FREE_PHASE)) begin
      if (!hold_phase) phase <= '0;
    end else if ((phase == PHASE_W'(FREE_PHASE - 1)) && skip_phase) begin
      phase <= '0;
    end else begin
      phase <= phase + PHASE_W'(1);
    end
  end

  assign xing = rst_n && (phase == '0);

  // CROSSING CONTEXT
  // A BCR ends the orbit early, except inside a restart orbit where it is never
  // taken. The first crossing after reset opens a discard restart.
  ulm_ctx_t               ctx;
  logic                   started;
  logic     [ORBIT_W-1:0] orbit_in_nibble;
  logic                   orbit_start;
  logic                   last_of_orbit;

  assign last_of_orbit = (32'(ctx.bunch) == ORBIT_LEN - 1) || (bcr && !ctx.restart);
  assign orbit_start   = last_of_orbit && (32'(orbit_in_nibble) == NIBBLE_ORBITS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started         <= 1'b0;
      ctx             <= '0;
      orbit_in_nibble <= '0;
    end else if (xing) begin
      started <= 1'b1;
      ctx.run <= 1'b1;
      if (!started) begin
        ctx.bunch   <= '0;
        ctx.restart <= 1'b1;
        ctx.discard <= 1'b1;
      end else if (last_of_orbit) begin
        ctx.bunch <= '0;
        ctx.orbit <= ctx.orbit + 1;
        if (orbit_start) begin
          orbit_in_nibble <= '0;
          ctx.tag         <= ctx.tag + NTAG_W'(1);
          ctx.restart     <= 1'b1;
          ctx.discard     <= 1'b0;
          ctx.nib_bad     <= 1'b0;
        end else begin
          orbit_in_nibble <= orbit_in_nibble + ORBIT_W'(1);
          ctx.restart     <= 1'b0;
          ctx.discard     <= 1'b0;
          ctx.nib_bad     <= ctx.nib_bad || (32'(ctx.bunch) != ORBIT_LEN - 1);
        end
      end else begin
        ctx.bunch <= ctx.bunch + BUNCH_W'(1);
      end
    end
  end

  // GROUP COUNTS
  // Each crossing's counts arrive at IN_PHASE of the next crossing.
  ulm_ctx_t held_ctx;
  logic     held_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (xing) begin
      held_valid <= started;
      held_ctx   <= ctx;
    end
  end

  ulm_ctx_if ctx_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_grp_if grp ();
  ulm_rdo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_bist_if #(.NUM_RAMS(NUM_BANKS)) bist ();

  always_comb begin
    ctx_bus.phase         = phase;
    ctx_bus.xing          = xing;
    ctx_bus.ctx           = ctx;
    ctx_bus.soft_reset    = 1'b0;
    cfg_bus.cfg           = '0;
    cfg_bus.cfg.orbit_len = LEN_W'(ORBIT_LEN);
    cfg_bus.ctrl          = '0;
    grp.valid             = held_valid && (phase == PHASE_W'(IN_PHASE));
    grp.ctx               = held_ctx;
    grp.hits              = hits;
    for (int g = 0; g < NUM_GROUPS; g++) grp.zero[g] = (hits[g] == '0);
    grp.port_err = port_err;
    bist.cmd     = '0;
  end

  ulm_hist_acc dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (grp),
      .rdo  (rdo),
      .err  (err),
      .stat (stat),
      .bist (bist)
  );

  // WATCHED WORD
  // The watched word is chosen freely during reset and held afterwards.
  logic [SLOT_AW-1:0] watched_bunch;
  logic [$clog2(NUM_PORTS)-1:0] watched_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_bunch <= watch_bunch;
      watched_port  <= watch_port;
    end
  end

  logic [    ZC_W-1:0] shadow_zc;
  logic [    HS_W-1:0] shadow_hs;
  logic [    ZC_W-1:0] expected_zc;
  logic [    HS_W-1:0] expected_hs;
  logic                expected_valid;
  logic [ READS_W-1:0] reads;
  logic                readout_open;
  logic                watched_in;
  logic                watched_out;
  logic [HITCNT_W-1:0] watched_hits;

  assign watched_in = grp.valid && (grp.ctx.bunch == BUNCH_W'(watched_bunch));
  assign watched_out  = rdo.valid && (rdo.bunch == BUNCH_W'(watched_bunch)) &&
      (rdo.port == watched_port);
  assign watched_hits = hits[GROUPS_PER_PORT*watched_port];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid <= 1'b0;
      reads          <= '0;
      readout_open   <= 1'b0;
    end else begin
      if (watched_in) begin
        if (grp.ctx.restart) begin
          expected_zc    <= shadow_zc;
          expected_hs    <= shadow_hs;
          expected_valid <= !grp.ctx.discard;
          shadow_zc      <= ZC_W'(watched_hits == '0);
          shadow_hs      <= HS_W'(watched_hits);
        end else begin
          shadow_zc <= shadow_zc + ZC_W'(watched_hits == '0);
          shadow_hs <= shadow_hs + HS_W'(watched_hits);
        end
      end
      if (rdo.start) begin
        readout_open <= 1'b1;
        reads        <= '0;
      end else if (watched_out) begin
        reads <= reads + READS_W'(1);
      end
      if (rdo.done) readout_open <= 1'b0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assume (32'(watched_bunch) < ORBIT_LEN);
      for (int g = 0; g < NUM_GROUPS; g++) assume (hits[g] <= HITCNT_W'(16));
      // Only the watched group carries hits, to keep the ECC logic of the other
      // words constant for the solver.
      for (int g = 0; g < NUM_GROUPS; g++)
      if (g != GROUPS_PER_PORT * int'(watched_port)) assume (hits[g] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (rdo.valid) assert (readout_open);
      if (rdo.valid) assert (32'(rdo.bunch) < ORBIT_LEN);
      if (watched_out) assert (expected_valid && (reads == '0));
      if (watched_out) assert (rdo.word[0].zc == expected_zc);
      if (watched_out) assert (rdo.word[0].hs == expected_hs);
      if (watched_out) assert (rdo.ecc == ECC_OK);
      if (rdo.done) assert ((reads + READS_W'(watched_out)) == READS_W'(1));
      if (stat.acc_idle) assert (!readout_open);
    end
  end

  // reached states, for the cover run
  logic short_orbit_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) short_orbit_seen <= 1'b0;
    else if (xing && started && last_of_orbit && (32'(ctx.bunch) != ORBIT_LEN - 1))
      short_orbit_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) cover (rdo.done);
    if (rst_n) cover (rdo.done && short_orbit_seen);
    if (rst_n) cover (watched_out && expected_valid && (expected_zc != '0) && (expected_hs != '0));
  end

endmodule
