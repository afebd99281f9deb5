// Proof harness for the read-and-restart of the auxiliary histogram at eight slots.

// The prove task takes the stand-in code of the accumulator's proof in place of the extended
// Hamming code, with the bound checker, and closes by induction on the invariants at the end. The
// ecc task proves that the real code decodes its own codewords clean at both widths.
module ulm_aux_hist_formal
  import ulm_pkg::*;
#(
    parameter int ORBIT_LEN = NUM_SLOTS,
    parameter int NIBBLE_ORBITS = 2,
    parameter int IN_PHASE = 4
) (
    input logic                                      clk,
    input logic                                      bcr,         // adopt a BCR at this crossing
    input logic [          BUNCH_W-1:0]              jump_bunch,  // bunch that the BCR jumps to
    input logic                                      extend,      // run the nibble one orbit more
    input logic                                      hold_phase,  // stretch the free phase
    input logic                                      skip_phase,  // leave out the free phase
    input logic [         NUM_BINS-1:0][LECNT_W-1:0] le_count,
    input logic [        NUM_COINC-1:0]              coinc,
    input logic [          LECNT_W-1:0]              oot_count,
    input logic [$clog2(NUM_SLOTS)-1:0]              watch_bunch  // sampled during reset
);

  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int ORBIT_COUNT_W = $clog2(NIBBLE_ORBITS + 1);
  localparam int XFER_PHASE = 10;
  localparam int OUT_PHASE = 5;
  localparam int WRITE_PHASE = 7;
  localparam logic [AUX_BIN_W-1:0] BIN_MAX = '1;
  localparam logic [AUX_COINC_W-1:0] COINC_MAX = '1;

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
  // A BCR outside a restart orbit jumps to any bunch, and a jump to bunch 0 ends the orbit. A
  // nibble can run more orbits than its size. The first crossing after reset opens a discard
  // restart.
  ulm_ctx_t                     ctx;
  logic                         started;
  logic     [ORBIT_COUNT_W-1:0] orbit_in_nibble;
  logic                         last_of_orbit;
  logic                         last_orbit;
  logic                         jump;

  assign jump = bcr && !ctx.restart;
  assign last_of_orbit = jump ? (jump_bunch == '0) : (32'(ctx.bunch) == ORBIT_LEN - 1);
  assign last_orbit = (32'(orbit_in_nibble) == NIBBLE_ORBITS - 1);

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
        if (last_orbit && !extend) begin
          orbit_in_nibble <= '0;
          ctx.tag         <= ctx.tag + NTAG_W'(1);
          ctx.restart     <= 1'b1;
          ctx.discard     <= 1'b0;
        end else begin
          if (!last_orbit) orbit_in_nibble <= orbit_in_nibble + ORBIT_COUNT_W'(1);
          ctx.restart <= 1'b0;
          ctx.discard <= 1'b0;
        end
      end else if (jump) begin
        ctx.bunch <= jump_bunch;
      end else begin
        ctx.bunch <= ctx.bunch + BUNCH_W'(1);
      end
    end
  end

  // CROSSING VALUES
  // Each crossing's values arrive at IN_PHASE of the next crossing.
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
  ulm_aux_if aux ();
  ulm_ardo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_bist_if #(.NUM_RAMS(1)) bist ();

  always_comb begin
    ctx_bus.phase         = phase;
    ctx_bus.xing          = xing;
    ctx_bus.ctx           = ctx;
    ctx_bus.soft_reset    = 1'b0;
    cfg_bus.cfg           = '0;
    cfg_bus.cfg.orbit_len = LEN_W'(ORBIT_LEN);
    cfg_bus.cfg.sec_aux   = 1'b1;
    cfg_bus.ctrl          = '0;
    aux.valid             = held_valid && (phase == PHASE_W'(IN_PHASE));
    aux.ctx               = held_ctx;
    aux.le_count          = le_count;
    aux.coinc             = coinc;
    aux.oot_count         = oot_count;
    for (int k = 0; k < NUM_BINS; k++) aux.check[k] = ^le_count[k];
    aux.check[NUM_BINS]   = ^coinc;
    aux.check[NUM_BINS+1] = ^oot_count;
    bist.cmd              = '0;
  end

  ulm_aux_hist dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (aux),
      .rdo  (rdo),
      .err  (err),
      .stat (stat),
      .bist (bist)
  );

  // WATCHED WORD
  // The solver picks one bunch during reset. The reference starts from the word the RAM holds
  // then, which must be a codeword, so that no flag is needed for a word not yet written.
  logic          [SLOT_AW-1:0] watched_bunch;
  ulm_aux_word_t               ram_word;

  ulm_aux_word_t               reset_word;

  assign ram_word   = dut.u_ram.g_ff.mem[watched_bunch];
  assign reset_word = dut.u_ram.g_ff.mem[watch_bunch];

  always_ff @(posedge clk) begin
    if (!rst_n) watched_bunch <= watch_bunch;
  end

  // CROSSING STAGES
  // A crossing waits from its arrival to the transfer phase and is then active until the next
  // transfer.
  typedef struct packed {
    logic                             valid;
    logic [BUNCH_W-1:0]               bunch;
    logic                             restart;    // restart or discard
    logic                             discard;
    logic [NUM_BINS-1:0][LECNT_W-1:0] le_count;
    logic [NUM_COINC-1:0]             coinc;
    logic [LECNT_W-1:0]               oot_count;
  } stage_t;

  stage_t arriving;
  stage_t waiting;
  stage_t active;
  logic   transfer;

  always_comb begin
    arriving.valid     = aux.valid;
    arriving.bunch     = aux.ctx.bunch;
    arriving.restart   = aux.ctx.restart || aux.ctx.discard;
    arriving.discard   = aux.ctx.discard;
    arriving.le_count  = le_count;
    arriving.coinc     = coinc;
    arriving.oot_count = oot_count;
  end

  assign transfer = (phase == PHASE_W'(XFER_PHASE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting.valid <= 1'b0;
      active.valid  <= 1'b0;
    end else if (transfer) begin
      waiting.valid <= 1'b0;
      active        <= waiting;
    end else if (arriving.valid) begin
      waiting <= arriving;
    end
  end

  // REFERENCE WORD
  // The sums since the word's last restart, saturating, updated when the active crossing
  // writes the word back.
  typedef struct packed {
    logic [NUM_BINS-1:0][AUX_BIN_W-1:0] bin;
    ulm_aux_cw2_t                       rest;
  } fields_t;

  fields_t       stored;
  fields_t       updated;
  logic          active_watched;
  ulm_aux_word_t expected;

  assign active_watched = active.valid && (active.bunch == BUNCH_W'(watched_bunch));

  always_comb begin
    for (int k = 0; k < NUM_BINS; k++) begin
      logic [AUX_BIN_W:0] sum;
      sum = {1'b0, stored.bin[k]} + (AUX_BIN_W + 1)'(active.le_count[k]);
      if (active.restart) updated.bin[k] = AUX_BIN_W'(active.le_count[k]);
      else updated.bin[k] = sum[AUX_BIN_W] ? BIN_MAX : sum[AUX_BIN_W-1:0];
    end
    for (int j = 0; j < NUM_COINC; j++) begin
      logic [AUX_COINC_W:0] sum;
      sum = {1'b0, stored.rest.coinc[j]} + (AUX_COINC_W + 1)'(active.coinc[j]);
      if (active.restart) updated.rest.coinc[j] = AUX_COINC_W'(active.coinc[j]);
      else updated.rest.coinc[j] = sum[AUX_COINC_W] ? COINC_MAX : sum[AUX_COINC_W-1:0];
    end
    begin
      logic [AUX_BIN_W:0] sum;
      sum = {1'b0, stored.rest.oot} + (AUX_BIN_W + 1)'(active.oot_count);
      if (active.restart) updated.rest.oot = AUX_BIN_W'(active.oot_count);
      else updated.rest.oot = sum[AUX_BIN_W] ? BIN_MAX : sum[AUX_BIN_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored.bin  <= {reset_word.data1, reset_word.data0};
      stored.rest <= reset_word.data2;
    end else if (active_watched && (phase == PHASE_W'(WRITE_PHASE))) begin
      stored <= updated;
    end
  end

  // The expected word carries the check bits of the code in use, so the data task compares it
  // under the stand-in code and the simulator under the real one.
  assign expected.data0 = stored.bin[3:0];
  assign expected.data1 = stored.bin[7:4];
  assign expected.data2 = stored.rest;

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_check0 (
      .data (expected.data0),
      .check(expected.check0)
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_check1 (
      .data (expected.data1),
      .check(expected.check1)
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW2_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_check2 (
      .data (expected.data2),
      .check(expected.check2)
  );

  // READOUT TRACKING
  // A restart crossing owes one word.
  logic watched_out;
  logic owed;
  logic read_done;

  assign watched_out = rdo.valid && (rdo.bunch == BUNCH_W'(watched_bunch));
  assign owed = active_watched && active.restart && !active.discard;

  always_ff @(posedge clk) begin
    if (!rst_n || transfer) read_done <= 1'b0;
    else if (watched_out) read_done <= 1'b1;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assume (32'(watched_bunch) < ORBIT_LEN);
      assume (32'(jump_bunch) < ORBIT_LEN);
      for (int k = 0; k < NUM_BINS; k++) assume (le_count[k] <= LECNT_W'(128));
      assume (oot_count <= LECNT_W'(128));
    end
  end

  // Deferred assertions, taken in their own cycle, as in the accumulator's harness
  always_comb begin
    if (rst_n) begin
      // a word leaves once, in its restart crossing, with the sums since its last restart
      if (watched_out) assert (owed && !read_done && (phase == PHASE_W'(OUT_PHASE)));
      if (watched_out) assert (rdo.word == expected);
      if (owed && (phase == PHASE_W'(WRITE_PHASE))) assert (read_done);
    end
  end


  // INDUCTION INVARIANTS
  // Facts of the harness and of the unit's pipeline that let the proof close without walking a
  // whole nibble.
  localparam int READ_PHASE = 3;
  localparam int DECODE_PHASE = 4;
  localparam int WDATA_PHASE = 6;

  function automatic logic [AUX_CHECK_NUM-1:0] value_check(input stage_t stage);
    logic [AUX_CHECK_NUM-1:0] check;
    for (int k = 0; k < NUM_BINS; k++) check[k] = ^stage.le_count[k];
    check[NUM_BINS]   = ^stage.coinc;
    check[NUM_BINS+1] = ^stage.oot_count;
    return check;
  endfunction

  localparam int VALUES_W = NUM_BINS * LECNT_W + NUM_COINC + LECNT_W + AUX_CHECK_NUM;

  function automatic logic same_values(input stage_t stage, input logic [VALUES_W-1:0] values);
    return values == {stage.le_count, stage.coinc, stage.oot_count, value_check(stage)};
  endfunction

  // check bits of the word in the RAM, on its own data
  ulm_aux_word_t ram_checked;

  assign ram_checked.data0 = ram_word.data0;
  assign ram_checked.data1 = ram_word.data1;
  assign ram_checked.data2 = ram_word.data2;

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_ram_check0 (
      .data (ram_word.data0),
      .check(ram_checked.check0)
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_ram_check1 (
      .data (ram_word.data1),
      .check(ram_checked.check1)
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW2_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_ram_check2 (
      .data (ram_word.data2),
      .check(ram_checked.check2)
  );

  // written word of the watched crossing, with its own check bits
  ulm_aux_word_t sum_checked;

  assign sum_checked.data0 = updated.bin[3:0];
  assign sum_checked.data1 = updated.bin[7:4];
  assign sum_checked.data2 = updated.rest;

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_sum_check0 (
      .data (sum_checked.data0),
      .check(sum_checked.check0)
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_sum_check1 (
      .data (sum_checked.data1),
      .check(sum_checked.check1)
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW2_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_sum_check2 (
      .data (sum_checked.data2),
      .check(sum_checked.check2)
  );

  // The RAM holds a codeword of the code in use when the reference takes it at reset.
`ifdef FORMAL
  logic rdo_q_owed;

  assign rdo_q_owed = active.valid && active.restart && !active.discard;

  always_comb begin
    if (!rst_n && (reset_count != '0)) assume (watch_bunch == watched_bunch);
    if (!rst_n) assume (ram_word == ram_checked);
  end

  always_comb begin
    if (rst_n) begin
      assert (phase <= PHASE_W'(FREE_PHASE));
      if (!started) assert (orbit_in_nibble == '0);
      if (started) assert (ctx.run && (32'(ctx.bunch) < ORBIT_LEN));
      if (started) assert (32'(orbit_in_nibble) < NIBBLE_ORBITS);
      if (started) assert (!ctx.discard || ctx.restart);
      if (held_valid) assert (started && held_ctx.run && (32'(held_ctx.bunch) < ORBIT_LEN));
      if (held_valid) assert (!held_ctx.discard || held_ctx.restart);

      // voted state agrees with itself and with the harness
      assert (!dut.drop_old);
      assert ((dut.u_drop.copy_q[0] == dut.u_drop.copy_q[1]) &&
              (dut.u_drop.copy_q[0] == dut.u_drop.copy_q[2]));
      assert ((dut.u_pend.copy_q[0] == dut.u_pend.copy_q[1]) &&
              (dut.u_pend.copy_q[0] == dut.u_pend.copy_q[2]));
      assert ((dut.u_act.copy_q[0] == dut.u_act.copy_q[1]) &&
              (dut.u_act.copy_q[0] == dut.u_act.copy_q[2]));
      assert ((dut.u_command.copy_q[0] == dut.u_command.copy_q[1]) &&
              (dut.u_command.copy_q[0] == dut.u_command.copy_q[2]));
      assert (dut.pend.valid == waiting.valid);
      assert (dut.act.valid == active.valid);
      if (waiting.valid) begin
        assert ((phase > PHASE_W'(IN_PHASE)) && (phase <= PHASE_W'(XFER_PHASE)));
        assert ((dut.pend.bunch == waiting.bunch) && (dut.pend.restart == waiting.restart) &&
                (dut.pend.discard == waiting.discard));
        assert (same_values(waiting, dut.pend_values));
        assert (32'(waiting.bunch) < ORBIT_LEN);
        assert (!waiting.discard || waiting.restart);
      end
      if (active.valid) begin
        assert ((dut.act.bunch == active.bunch) && (dut.act.restart == active.restart) &&
                (dut.act.discard == active.discard));
        assert (same_values(active, dut.act_values));
        assert (32'(active.bunch) < ORBIT_LEN);
        assert (!active.discard || active.restart);
      end

      // RAM command of the phase
      assert (dut.command.read == (active.valid && !active.discard &&
                                   (phase == PHASE_W'(READ_PHASE))));
      assert (dut.command.write == (active.valid && (phase == PHASE_W'(WRITE_PHASE))));
      if (dut.command.read || dut.command.write)
        assert (dut.command.addr == active.bunch[SLOT_AW-1:0]);

      // the watched word in the RAM and in the pipeline
      assert (ram_word == expected);
      if (active_watched && !active.discard && (phase == PHASE_W'(DECODE_PHASE)))
        assert (dut.read_word == expected);
      if (active_watched && !active.discard && (phase >= PHASE_W'(OUT_PHASE)) &&
          (phase <= PHASE_W'(WRITE_PHASE))) begin
        assert (dut.out_word == expected);
        assert ((dut.old_fields.le_bin == stored.bin) && (dut.old_fields.rest == stored.rest));
        assert (dut.old_dbe == '0);
        assert (dut.old_ecc != ECC_UNCORR);
        assert (dut.old_parity == {^stored.rest, ^stored.bin[7:4], ^stored.bin[3:0]});
      end
      if (active_watched && (phase >= PHASE_W'(WDATA_PHASE)) && (phase <= PHASE_W'(WRITE_PHASE)))
        assert ((dut.new_fields.le_bin == updated.bin) && (dut.new_fields.rest == updated.rest) &&
                (dut.new_check[0] == sum_checked.check0) && (dut.new_check[1] == sum_checked.check1) &&
                (dut.new_check[2] == sum_checked.check2));
      if (active_watched && (phase == PHASE_W'(WRITE_PHASE)))
        assert (dut.write_word == sum_checked);
      // event register and the bound checker's tallies
      assert ((dut.u_event.copy_q[0] == dut.u_event.copy_q[1]) &&
              (dut.u_event.copy_q[0] == dut.u_event.copy_q[2]));
      if (dut.event_q.raise) assert (phase == PHASE_W'(OUT_PHASE));
      if ((phase >= PHASE_W'(1)) && (phase <= PHASE_W'(READ_PHASE)))
        assert (!dut.u_checker.read_seen);
      if ((phase >= PHASE_W'(1)) && (phase <= PHASE_W'(WRITE_PHASE)))
        assert (!dut.u_checker.write_seen);
      if ((phase >= PHASE_W'(1)) && (phase <= PHASE_W'(OUT_PHASE)))
        assert (!dut.u_checker.rdo_seen && !dut.u_checker.event_seen);
      if ((phase > PHASE_W'(OUT_PHASE)) && (phase <= PHASE_W'(XFER_PHASE)))
        assert (dut.u_checker.rdo_seen == (active.valid && active.restart && !active.discard));
      assert (dut.u_checker.rdo_valid_q == (rdo_q_owed && (phase == PHASE_W'(OUT_PHASE + 1))));
      assert (dut.u_checker.off_cycles == '0);
      assert (read_done == (owed && (phase > PHASE_W'(OUT_PHASE)) &&
                            (phase <= PHASE_W'(XFER_PHASE))));
    end
  end
`endif

`ifndef FORMAL
  // CONCURRENT FORM FOR THE SIMULATOR
  a_word_read_in_own_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_out |-> owed && !read_done && (phase == PHASE_W'(OUT_PHASE)));

  a_word_sums_since_restart :
  assert property (@(posedge clk) disable iff (!rst_n) watched_out |-> rdo.word == expected);

  a_word_read_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed && (phase == PHASE_W'(OUT_PHASE)) |-> watched_out ##1 read_done);

  a_word_restarted_once_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed && (phase == PHASE_W'(WRITE_PHASE)) |-> read_done);

  // The induction leaves the other words free, so this one is checked in the simulator only.
  a_no_event_on_clean_words :
  assert property (@(posedge clk) disable iff (!rst_n) !err.valid);
`endif

endmodule
