// Proof harness for the read-and-restart of the histogram accumulator at eight slots.

// The control task proves the schedule and read-once assertions with the data ones left out,
// and the data task proves the data ones with the control ones assumed.
`ifdef ULM_PROOF_CONTROL
`define ULM_CONTROL_CHECK assert final
`define ULM_DATA_CHECK if (1'b0) assert final
`elsif ULM_PROOF_DATA
`define ULM_CONTROL_CHECK assume final
`define ULM_DATA_CHECK assert final
`else
`define ULM_CONTROL_CHECK assert final
`define ULM_DATA_CHECK assert final
`endif

module ulm_hist_acc_formal
  import ulm_pkg::*;
#(
    parameter int ORBIT_LEN = NUM_SLOTS,
    parameter int NIBBLE_ORBITS = 2,
    parameter int IN_PHASE = 4
) (
    input logic                                       clk,
    input logic                                       bcr,          // adopt a BCR at this crossing
    input logic [          BUNCH_W-1:0]               jump_bunch,   // bunch that the BCR jumps to
    input logic                                       extend,       // run the nibble one orbit more
    input logic                                       hold_phase,   // stretch the free phase
    input logic                                       skip_phase,   // leave out the free phase
    input logic [       NUM_GROUPS-1:0][HITCNT_W-1:0] hits,
    input logic [        NUM_PORTS-1:0]               port_err,
    input logic [$clog2(NUM_SLOTS)-1:0]               watch_bunch,  // sampled during reset
    input logic [$clog2(NUM_PORTS)-1:0]               watch_port
);

  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ORBIT_COUNT_W = $clog2(NIBBLE_ORBITS + 1);
  localparam int XFER_PHASE = 10;
  localparam logic [HS_W-1:0] HS_MAX = '1;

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
  // A BCR jumps to any bunch, and a jump to bunch 0 ends the orbit. It is never
  // taken inside a restart orbit. A nibble can run more orbits than its size, as
  // after a marked crossing, and a nibble cut or stretched is flagged. The first
  // crossing after reset opens a discard restart.
  ulm_ctx_t                     ctx;
  logic                         started;
  logic     [ORBIT_COUNT_W-1:0] orbit_in_nibble;
  logic                         orbit_start;
  logic                         last_of_orbit;
  logic                         jump;
  logic                         last_orbit;

  assign jump = bcr && !ctx.restart;
  assign last_of_orbit = jump ? (jump_bunch == '0) : (32'(ctx.bunch) == ORBIT_LEN - 1);
  assign last_orbit = (32'(orbit_in_nibble) == NIBBLE_ORBITS - 1);
  assign orbit_start = last_of_orbit && last_orbit && !extend;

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
          if (!last_orbit) orbit_in_nibble <= orbit_in_nibble + ORBIT_COUNT_W'(1);
          ctx.restart <= 1'b0;
          ctx.discard <= 1'b0;
          ctx.nib_bad <= ctx.nib_bad || jump || last_orbit;
        end
      end else if (jump) begin
        ctx.bunch   <= jump_bunch;
        ctx.nib_bad <= 1'b1;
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
    ctx_bus.phase           = phase;
    ctx_bus.xing            = xing;
    ctx_bus.ctx             = ctx;
    ctx_bus.soft_reset      = 1'b0;
    cfg_bus.cfg             = '0;
    cfg_bus.cfg.orbit_len   = LEN_W'(ORBIT_LEN);
    cfg_bus.cfg.nibble_size = NSIZE_W'($clog2(NIBBLE_ORBITS));
    cfg_bus.ctrl            = '0;
    grp.valid               = held_valid && (phase == PHASE_W'(IN_PHASE));
    grp.ctx                 = held_ctx;
    grp.hits                = hits;
    for (int g = 0; g < NUM_GROUPS; g++) grp.zero[g] = (hits[g] == '0);
    for (int g = 0; g < NUM_GROUPS; g++) grp.check[g] = ^{hits[g], grp.zero[g]};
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
  // The solver picks one bunch and port during reset, and they are held after.
  // Bank b reads its even port in phase 2b and its odd port one phase later. The
  // word leaves two phases after its read and is written back one phase after that.
  logic [SLOT_AW-1:0] watched_bunch;
  logic [ PORT_W-1:0] watched_port;
  logic [ BANK_W-1:0] watched_bank;
  logic [PHASE_W-1:0] out_phase;
  logic [PHASE_W-1:0] write_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_bunch <= watch_bunch;
      watched_port  <= watch_port;
    end
  end

  assign watched_bank = watched_port[PORT_W-1:1];
  assign out_phase = PHASE_W'(2 * watched_bank) + PHASE_W'(watched_port[0]) + PHASE_W'(2);
  assign write_phase = out_phase + PHASE_W'(1);

  // CROSSING STAGES
  // A crossing waits from its arrival to the transfer phase and is then active
  // until the next transfer. Only the watched port's counts are kept.
  typedef struct packed {
    logic                                     valid;
    logic [BUNCH_W-1:0]                       bunch;
    logic                                     restart;  // restart or discard
    logic                                     discard;
    logic [GROUPS_PER_PORT-1:0]               zero;
    logic [GROUPS_PER_PORT-1:0][HITCNT_W-1:0] hits;
  } stage_t;

  stage_t arriving;
  stage_t waiting;
  stage_t active;
  logic   transfer;

  always_comb begin
    arriving.valid   = grp.valid;
    arriving.bunch   = grp.ctx.bunch;
    arriving.restart = grp.ctx.restart || grp.ctx.discard;
    arriving.discard = grp.ctx.discard;
    arriving.zero    = grp.zero[GROUPS_PER_PORT*watched_port+:GROUPS_PER_PORT];
    arriving.hits    = grp.hits[GROUPS_PER_PORT*watched_port+:GROUPS_PER_PORT];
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
  // The counts since the word's last restart, with the saturation of the spec,
  // updated when the active crossing writes the word back.
  ulm_hdata_t stored;
  ulm_hdata_t updated;
  logic       known;
  logic       active_watched;
  logic       stored_poison;

  assign active_watched = active.valid && (active.bunch == BUNCH_W'(watched_bunch));

  always_comb begin
    stored_poison = 1'b0;
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      logic [ZC_W:0] zc_sum;
      logic [HS_W:0] hs_sum;

      zc_sum = {1'b0, stored[j].zc} + (ZC_W + 1)'(active.zero[j]);
      hs_sum = {1'b0, stored[j].hs} + (HS_W + 1)'(active.hits[j]);
      if (active.restart) begin
        updated[j].zc = ZC_W'(active.zero[j]);
        updated[j].hs = HS_W'(active.hits[j]);
      end else begin
        updated[j].zc = zc_sum[ZC_W] ? ZC_POISON : zc_sum[ZC_W-1:0];
        updated[j].hs = hs_sum[HS_W] ? HS_MAX : hs_sum[HS_W-1:0];
      end
      if (stored[j].zc == ZC_POISON) stored_poison = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= 1'b0;
    end else if (active_watched && (phase == write_phase)) begin
      stored <= updated;
      known  <= 1'b1;
    end
  end

  // READOUT TRACKING
  // A restart crossing owes one read of the word. Reads of one nibble are counted
  // from the active restart of bunch 0.
  logic       watched_out;
  logic       owed;
  logic       read_done;
  logic [1:0] reads;
  logic       window;

  assign watched_out = rdo.valid && (rdo.bunch == BUNCH_W'(watched_bunch)) &&
      (rdo.port == watched_port);
  assign owed = active_watched && active.restart && !active.discard;

  always_ff @(posedge clk) begin
    if (!rst_n || transfer) begin
      read_done <= 1'b0;
    end else if (watched_out) begin
      read_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads <= '0;
    end else if (transfer && waiting.valid && waiting.restart && !waiting.discard &&
                 (waiting.bunch == '0)) begin
      reads <= '0;
    end else if (watched_out && (reads != 2'd3)) begin
      reads <= reads + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) window <= 1'b0;
    else if (rdo.start) window <= 1'b1;
    else if (rdo.done) window <= 1'b0;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assume (32'(watched_bunch) < ORBIT_LEN);
      assume (32'(jump_bunch) < ORBIT_LEN);
      for (int g = 0; g < NUM_GROUPS; g++) assume (hits[g] <= HITCNT_W'(16));
    end
  end

  // The checks are deferred assertions in combinational blocks. The proof takes them in
  // their own cycle, so that one induction step covers them, where a clocked check would
  // look at the cycle before and leave it free. The simulator checks the settled values.
  always_comb begin
    if (rst_n) begin
      // a word leaves once, in its restart crossing, with the counts since the last restart
      if (watched_out) `ULM_CONTROL_CHECK (owed && known && !read_done && (phase == out_phase));
      if (watched_out) `ULM_DATA_CHECK (rdo.word == stored);
      if (watched_out) `ULM_DATA_CHECK (rdo.ecc == (stored_poison ? ECC_POISON : ECC_OK));
      if (owed && (phase == write_phase)) `ULM_CONTROL_CHECK (read_done);
      // every word of a nibble is read out once between start and done
      if (rdo.done) `ULM_CONTROL_CHECK (reads == 2'd1);
      if (rdo.valid) `ULM_CONTROL_CHECK (window);
    end
  end

`ifndef FORMAL
  // CONCURRENT FORM FOR THE SIMULATOR
  a_word_read_in_own_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_out |-> owed && known && !read_done && (phase == out_phase));

  a_word_counts_since_restart :
  assert property (@(posedge clk) disable iff (!rst_n) watched_out |-> rdo.word == stored);

  a_word_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_out |-> rdo.ecc == (stored_poison ? ECC_POISON : ECC_OK));

  a_word_read_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed && (phase == out_phase) |-> watched_out ##1 read_done);

  a_word_restarted_once_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed && (phase == write_phase) |-> read_done);

  a_one_read_per_readout :
  assert property (@(posedge clk) disable iff (!rst_n) rdo.done |-> reads == 2'd1);

  a_words_inside_readout :
  assert property (@(posedge clk) disable iff (!rst_n) rdo.valid |-> window);
`endif

  // INDUCTION INVARIANTS
  // Facts of the harness and of the accumulator's pipeline that let the proof
  // close without walking a whole nibble.
  logic [HWORD_W-1:0] bank_word [NUM_BANKS];
  logic [HWORD_W-1:0] watched_word;

  // watched bank's pipeline, one stage per phase after its read
  typedef struct packed {
    logic                                     s1_here;
    logic [HWORD_W-1:0]                       read_word;
    logic [HDATA_W-1:0]                       dec_data;
    logic                                     dec_sbe;
    logic                                     dec_dbe;
    logic                                     s2_here;
    logic                                     s2_restart;
    logic                                     s2_dbe;
    logic [GROUPS_PER_PORT-1:0]               s2_zero;
    logic [GROUPS_PER_PORT-1:0][HITCNT_W-1:0] s2_hits;
    ulm_hdata_t                               word_data;
    logic                                     s3_here;
    ulm_hdata_t                               s3_data;
    logic [HCHECK_W-1:0]                      s3_check;
  } bank_view_t;

  bank_view_t bank_view[NUM_BANKS];
  bank_view_t view;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_peek
    assign bank_word[b] = dut.g_bank[b].u_bank.u_ram.g_ff.mem[{watched_bunch, watched_port[0]}];
    assign bank_view[b].s1_here = dut.g_bank[b].u_bank.decode_slot &&
        (dut.g_bank[b].u_bank.xing_bunch == BUNCH_W'(watched_bunch)) &&
        ((phase == PHASE_W'(2 * b + 2)) == watched_port[0]);
    assign bank_view[b].read_word = dut.g_bank[b].u_bank.read_word;
    assign bank_view[b].dec_data = dut.g_bank[b].u_bank.dec_data;
    assign bank_view[b].dec_sbe = dut.g_bank[b].u_bank.dec_sbe;
    assign bank_view[b].dec_dbe = dut.g_bank[b].u_bank.dec_dbe;
    assign bank_view[b].s2_here = dut.g_bank[b].u_bank.add_slot &&
        (dut.g_bank[b].u_bank.xing_bunch == BUNCH_W'(watched_bunch)) &&
        (dut.g_bank[b].u_bank.add_port == watched_port[0]);
    assign bank_view[b].s2_restart = dut.g_bank[b].u_bank.xing_restart;
    assign bank_view[b].s2_dbe = dut.g_bank[b].u_bank.s2_dbe;
    assign bank_view[b].s2_zero = dut.g_bank[b].u_bank.add_zero;
    assign bank_view[b].s2_hits = dut.g_bank[b].u_bank.add_hits;
    assign bank_view[b].word_data = dut.g_bank[b].u_bank.word_data;
    assign bank_view[b].s3_here = dut.g_bank[b].u_bank.write_slot &&
        (dut.g_bank[b].u_bank.ram_addr == {watched_bunch, watched_port[0]});
    assign bank_view[b].s3_data = dut.g_bank[b].u_bank.s3_data;
    assign bank_view[b].s3_check = dut.g_bank[b].u_bank.s3_check;
  end

  assign view = bank_view[watched_bank];

  // every bank's stages carry the active crossing, and its checks pass
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stages
    always_comb begin
      if (rst_n && dut.g_bank[b].u_bank.decode_slot)
        `ULM_CONTROL_CHECK (active.valid && (dut.g_bank[b].u_bank.xing_bunch == active.bunch) &&
                (dut.g_bank[b].u_bank.xing_discard == active.discard) &&
                (dut.g_bank[b].u_bank.xing_restart == active.restart));
      if (rst_n && dut.g_bank[b].u_bank.add_slot)
        `ULM_DATA_CHECK (active.valid && !dut.g_bank[b].u_bank.add_fail);
      if (rst_n && dut.g_bank[b].u_bank.write_slot)
        `ULM_CONTROL_CHECK (active.valid &&
                (dut.g_bank[b].u_bank.ram_addr == {active.bunch[SLOT_AW-1:0],
                                                   phase == PHASE_W'(2 * b + 4)}));
      if (rst_n && dut.g_bank[b].u_bank.word_event)
        `ULM_CONTROL_CHECK ((phase == PHASE_W'(2 * b + 2)) || (phase == PHASE_W'(2 * b + 3)));
      if (rst_n) begin
        `ULM_CONTROL_CHECK (dut.g_bank[b].u_bank.u_command.copy_q[0] == dut.g_bank[b].u_bank.u_command.copy_q[1]);
        `ULM_CONTROL_CHECK (dut.g_bank[b].u_bank.u_command.copy_q[0] == dut.g_bank[b].u_bank.u_command.copy_q[2]);
        `ULM_CONTROL_CHECK (dut.g_bank[b].u_bank.command.read == (dut.act.valid && !dut.act.discard &&
            ((b == 0) ? (phase == PHASE_W'(1)) :
                        ((phase == PHASE_W'(2 * b)) || (phase == PHASE_W'(2 * b + 1))))));
        `ULM_CONTROL_CHECK (dut.g_bank[b].u_bank.command.first == ((b == 0) && dut.act.valid &&
            !dut.act.discard && ((phase == PHASE_W'(FREE_PHASE)) || (phase == '0))));
        `ULM_CONTROL_CHECK (dut.g_bank[b].u_bank.command.write == (dut.act.valid &&
            ((phase == PHASE_W'(2 * b + 3)) || (phase == PHASE_W'(2 * b + 4)))));
        `ULM_CONTROL_CHECK (dut.g_bank[b].u_bank.command.addr == {dut.act.bunch[SLOT_AW-1:0],
            (phase == PHASE_W'(2 * b + 1)) || (phase == PHASE_W'(2 * b + 4))});
      end
      for (int k = 0; k < 3; k++) begin
        if (rst_n)
          `ULM_CONTROL_CHECK (dut.g_bank[b].u_bank.u_checker.reads_ago[k] ==
                  (active.valid && !active.discard &&
                   ((phase == PHASE_W'(2 * b + k + 1)) || (phase == PHASE_W'(2 * b + k + 2)))));
      end
    end
  end

  // the counts of every port keep their parity in both crossing stages
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int j = 0; j < GROUPS_PER_PORT; j++) begin
          if (waiting.valid)
            `ULM_DATA_CHECK (!(^{dut.pend_counts.hits[p][j], dut.pend_counts.zero[p][j],
                        dut.pend_counts.check[p][j]}));
          if (active.valid)
            `ULM_DATA_CHECK (!(^{dut.act_counts.hits[p][j], dut.act_counts.zero[p][j],
                        dut.act_counts.check[p][j]}));
        end
      end
    end
  end

  assign watched_word = bank_word[watched_bank];

  logic successor;       // ctx follows held_ctx in a restart orbit
  logic before_arrival;  // held_ctx is still to arrive in this crossing
  logic reading;         // the active crossing reads the previous nibble out
  logic early;           // ahead of the readout start
  logic after_out;       // past the watched word's output phase in this crossing

  function automatic logic opens(stage_t stage);
    return stage.valid && stage.restart && !stage.discard && (stage.bunch == '0);
  endfunction

  function automatic logic first_context(ulm_ctx_t value);
    return value.run && value.restart && value.discard && (value.bunch == '0);
  endfunction

  function automatic logic same_crossing(stage_t stage);
    return stage.valid && (stage.bunch == held_ctx.bunch) && (stage.discard == held_ctx.discard) &&
        (stage.restart == (held_ctx.restart || held_ctx.discard));
  endfunction

  function automatic logic last_bunch(logic [BUNCH_W-1:0] bunch);
    return 32'(bunch) == ORBIT_LEN - 1;
  endfunction

  function automatic logic closes(stage_t stage);
    return stage.valid && stage.restart && !stage.discard &&
        (32'(stage.bunch) == ORBIT_LEN - 1);
  endfunction

  assign successor = held_ctx.restart && (held_ctx.discard == ctx.discard) &&
      (held_ctx.bunch == ctx.bunch - BUNCH_W'(1));
  assign before_arrival = (phase >= PHASE_W'(1)) && (phase <= PHASE_W'(IN_PHASE));
  assign reading = active.valid && active.restart && !active.discard;
  assign early = (phase == PHASE_W'(FREE_PHASE)) || (phase <= PHASE_W'(1));
  assign after_out = (phase > out_phase) && (phase <= PHASE_W'(XFER_PHASE));

  // Check bits of the stored, read and written words, each computed on the word's
  // own data so that the solver compares like with like instead of XOR trees.
  logic [HCHECK_W-1:0] word_check;
  logic [HCHECK_W-1:0] read_check;
  logic [HCHECK_W-1:0] write_check;

  ulm_secded_enc #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_word_check (
      .data (watched_word[HDATA_W-1:0]),
      .check(word_check)
  );

  ulm_secded_enc #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_read_check (
      .data (view.read_word[HDATA_W-1:0]),
      .check(read_check)
  );

  ulm_secded_enc #(
      .DATA_W (HDATA_W),
      .CHECK_W(HCHECK_W)
  ) u_write_check (
      .data (view.s3_data),
      .check(write_check)
  );

  // A word that carries its own check bits decodes clean. The lemma is proved on
  // its own by the ecc task (ulm_secded_lemma) and assumed here.
  always_comb begin
    if (view.read_word[HWORD_W-1:HDATA_W] == read_check)
      assume ((view.dec_data == view.read_word[HDATA_W-1:0]) && !view.dec_sbe && !view.dec_dbe);
  end

  always_comb begin
    if (rst_n) begin
      `ULM_CONTROL_CHECK (phase <= PHASE_W'(FREE_PHASE));
      if (!started) `ULM_CONTROL_CHECK (orbit_in_nibble == '0);
      if (started) `ULM_CONTROL_CHECK (ctx.run && (32'(ctx.bunch) < ORBIT_LEN));
      if (started) `ULM_CONTROL_CHECK (32'(orbit_in_nibble) < NIBBLE_ORBITS);
      if (started) `ULM_CONTROL_CHECK (ctx.restart == (orbit_in_nibble == '0));
      if (started) `ULM_CONTROL_CHECK (!ctx.discard || ctx.restart);
      if (held_valid) `ULM_CONTROL_CHECK (held_ctx.run && (32'(held_ctx.bunch) < ORBIT_LEN));
      if (held_valid) `ULM_CONTROL_CHECK (!held_ctx.discard || held_ctx.restart);
      if (held_valid) `ULM_CONTROL_CHECK (started);
      `ULM_CONTROL_CHECK (!dut.drop_old);
      `ULM_CONTROL_CHECK ((dut.u_pend.copy_q[0] == dut.u_pend.copy_q[1]) &&
              (dut.u_pend.copy_q[0] == dut.u_pend.copy_q[2]));
      `ULM_CONTROL_CHECK ((dut.u_act.copy_q[0] == dut.u_act.copy_q[1]) &&
              (dut.u_act.copy_q[0] == dut.u_act.copy_q[2]));
      `ULM_CONTROL_CHECK (dut.pend.valid == waiting.valid);
      `ULM_CONTROL_CHECK (dut.act.valid == active.valid);
      if (waiting.valid) `ULM_CONTROL_CHECK (phase > PHASE_W'(IN_PHASE) && phase <= PHASE_W'(XFER_PHASE));
      if (waiting.valid) `ULM_CONTROL_CHECK (dut.pend.bunch == waiting.bunch);
      if (waiting.valid) `ULM_CONTROL_CHECK (dut.pend.restart == waiting.restart);
      if (waiting.valid) `ULM_CONTROL_CHECK (dut.pend.discard == waiting.discard);
      if (waiting.valid) `ULM_DATA_CHECK (dut.pend_counts.zero[watched_port] == waiting.zero);
      if (waiting.valid) `ULM_DATA_CHECK (dut.pend_counts.hits[watched_port] == waiting.hits);
      if (active.valid) `ULM_CONTROL_CHECK (dut.act.bunch == active.bunch);
      if (active.valid) `ULM_CONTROL_CHECK (dut.act.restart == active.restart);
      if (active.valid) `ULM_CONTROL_CHECK (dut.act.discard == active.discard);
      if (active.valid) `ULM_DATA_CHECK (dut.act_counts.zero[watched_port] == active.zero);
      if (active.valid) `ULM_DATA_CHECK (dut.act_counts.hits[watched_port] == active.hits);
      if (active.valid) `ULM_CONTROL_CHECK (32'(active.bunch) < ORBIT_LEN);
      if (waiting.valid) `ULM_CONTROL_CHECK (!waiting.discard || waiting.restart);
      if (active.valid) `ULM_CONTROL_CHECK (!active.discard || active.restart);
      if (known) `ULM_DATA_CHECK ((watched_word[HDATA_W-1:0] == stored) &&
                         (watched_word[HWORD_W-1:HDATA_W] == word_check));
      if (view.s1_here) `ULM_CONTROL_CHECK (active_watched && (phase == out_phase - PHASE_W'(1)));
      if (view.s1_here && !active.restart) `ULM_CONTROL_CHECK (known);
      if (view.s1_here && known && !active.discard)
        `ULM_DATA_CHECK ((view.read_word[HDATA_W-1:0] == stored) &&
                (view.read_word[HWORD_W-1:HDATA_W] == read_check));
      if (view.s2_here) `ULM_CONTROL_CHECK (active_watched && (phase == out_phase));
      if (view.s2_here) `ULM_DATA_CHECK ((view.s2_zero == active.zero) && (view.s2_hits == active.hits));
      if (view.s2_here) `ULM_CONTROL_CHECK (view.s2_restart == active.restart);
      if (view.s2_here && !active.restart) `ULM_DATA_CHECK (!view.s2_dbe);
      if (view.s2_here && known && !active.discard) `ULM_DATA_CHECK (view.word_data == stored);
      if (view.s3_here) `ULM_CONTROL_CHECK (active_watched && (phase == write_phase));
      if (active_watched && (phase == out_phase - PHASE_W'(1))) `ULM_CONTROL_CHECK (view.s1_here);
      if (active_watched && (phase == out_phase)) `ULM_CONTROL_CHECK (view.s2_here);
      if (active_watched && (phase == write_phase)) `ULM_CONTROL_CHECK (view.s3_here);
      if (view.s3_here) `ULM_DATA_CHECK ((view.s3_data == updated) && (view.s3_check == write_check));

      // consecutive crossings of a restart orbit
      if (started && ctx.restart && (ctx.bunch != '0)) `ULM_CONTROL_CHECK (held_valid && successor);
      if (waiting.valid && waiting.restart && (waiting.bunch != '0))
        `ULM_CONTROL_CHECK (active.valid && active.restart && (active.discard == waiting.discard) &&
                (active.bunch == waiting.bunch - BUNCH_W'(1)));
      if (before_arrival && held_valid && held_ctx.restart && (held_ctx.bunch != '0))
        `ULM_CONTROL_CHECK (active.valid && active.restart && (active.discard == held_ctx.discard) &&
                (active.bunch == held_ctx.bunch - BUNCH_W'(1)));
      if (held_valid && held_ctx.restart && !last_bunch(held_ctx.bunch))
        `ULM_CONTROL_CHECK (ctx.restart && (ctx.discard == held_ctx.discard) &&
                (ctx.bunch == held_ctx.bunch + BUNCH_W'(1)));
      if (waiting.valid && active.valid && active.restart && !last_bunch(active.bunch))
        `ULM_CONTROL_CHECK (waiting.restart && (waiting.discard == active.discard) &&
                (waiting.bunch == active.bunch + BUNCH_W'(1)));
      if (before_arrival && held_valid && active.valid && active.restart &&
          !last_bunch(active.bunch))
        `ULM_CONTROL_CHECK (held_ctx.restart && (held_ctx.discard == active.discard) &&
                (held_ctx.bunch == active.bunch + BUNCH_W'(1)));
      if (held_valid && !held_ctx.discard) `ULM_CONTROL_CHECK (!ctx.discard);
      if (waiting.valid && active.valid && !active.discard) `ULM_CONTROL_CHECK (!waiting.discard);
      if (before_arrival && held_valid && active.valid && !active.discard)
        `ULM_CONTROL_CHECK (!held_ctx.discard);
      if (!before_arrival && held_valid) `ULM_CONTROL_CHECK (dut.last_restart == held_ctx.restart);
      if (before_arrival && active.valid) `ULM_CONTROL_CHECK (dut.last_restart == active.restart);
      if (!active.valid && !waiting.valid) `ULM_CONTROL_CHECK (!dut.last_restart);
      if (held_valid && (phase > PHASE_W'(IN_PHASE)) && (phase <= PHASE_W'(XFER_PHASE)))
        `ULM_CONTROL_CHECK (waiting.valid);
      if (waiting.valid) `ULM_CONTROL_CHECK (held_valid && same_crossing(waiting));
      if (held_valid && ((phase == PHASE_W'(FREE_PHASE)) || (phase == '0)))
        `ULM_CONTROL_CHECK (same_crossing(active));

      // readout control
      if (waiting.valid) `ULM_CONTROL_CHECK (dut.pend.readout_first == opens(waiting));
      if (waiting.valid) `ULM_CONTROL_CHECK (dut.pend.readout_last == closes(waiting));
      if (active.valid) `ULM_CONTROL_CHECK (dut.act.readout_first == opens(active));
      if (active.valid) `ULM_CONTROL_CHECK (dut.act.readout_last == closes(active));
      `ULM_CONTROL_CHECK (dut.readout_open == (reading && !(opens(active) && early)));
      `ULM_CONTROL_CHECK (dut.start_q == (opens(active) && (phase == PHASE_W'(1))));
      `ULM_CONTROL_CHECK (dut.done_q == (closes(active) && (phase == PHASE_W'(XFER_PHASE))));
      `ULM_CONTROL_CHECK (window == dut.readout_open);
      `ULM_CONTROL_CHECK (dut.u_checker.open == dut.readout_open);
      if (dut.readout_open) `ULM_CONTROL_CHECK (dut.u_checker.open_tag == dut.header_tag);

      // reads of the running readout, and the word written before its first read
      if (reading && (active.bunch < BUNCH_W'(watched_bunch))) `ULM_CONTROL_CHECK (reads == 2'd0);
      if (reading && (active.bunch == BUNCH_W'(watched_bunch))) `ULM_CONTROL_CHECK (reads == 2'(read_done));
      if (reading && (active.bunch > BUNCH_W'(watched_bunch))) `ULM_CONTROL_CHECK (reads == 2'd1);
      if (active.valid && !active.discard) `ULM_CONTROL_CHECK (known);
      if (active.valid && active.discard && (active.bunch > BUNCH_W'(watched_bunch)))
        `ULM_CONTROL_CHECK (known);
      if (active_watched && (phase > write_phase) && (phase <= PHASE_W'(XFER_PHASE)))
        `ULM_CONTROL_CHECK (known);

      // the first crossings after reset
      if (!started) `ULM_CONTROL_CHECK (!held_valid && !waiting.valid && !active.valid);
      if (started && !held_valid) `ULM_CONTROL_CHECK (first_context(ctx) && !waiting.valid && !active.valid);
      if (!active.valid && held_valid) `ULM_CONTROL_CHECK (first_context(held_ctx));
      if (!active.valid && waiting.valid) `ULM_CONTROL_CHECK (waiting.discard && (waiting.bunch == '0));
      if (read_done) `ULM_CONTROL_CHECK (owed && after_out);
      if (owed && after_out) `ULM_CONTROL_CHECK (read_done);
      if (owed && (phase == out_phase)) `ULM_CONTROL_CHECK (watched_out);
    end
  end

  // reached states, counted by the simulator
  logic short_orbit_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) short_orbit_seen <= 1'b0;
    else if (xing && started && jump) short_orbit_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) cover (rdo.done);
    if (rst_n) cover (rdo.done && short_orbit_seen);
    if (rst_n) cover (watched_out && (stored[0].zc != '0) && (stored[0].hs != '0));
  end

endmodule

`undef ULM_CONTROL_CHECK
`undef ULM_DATA_CHECK
