// Proof harness for the sums, hand-over and clear of the background counters, one watched group.

// The solver picks the watched group during reset. The prove task closes by induction on the
// invariants at the end, which tie the unit's pipeline, hand-over state and watched sums to the
// harness. Soft reset and the section switch are left to the simulation testbenches. The control
// task proves the schedule, hand-over and tag assertions with the sum values left out, and the
// data tasks prove the sum values with the control assertions assumed, a quarter of the groups
// each.
`ifdef ULM_PROOF_CONTROL
`define ULM_BKG_CONTROL_CHECK assert
`define ULM_BKG_DATA_CHECK if (1'b0) assert
`elsif ULM_PROOF_DATA
`define ULM_BKG_CONTROL_CHECK assume
`define ULM_BKG_DATA_CHECK assert
`else
`define ULM_BKG_CONTROL_CHECK assert
`define ULM_BKG_DATA_CHECK assert
`endif

module ulm_bkg_count_formal
  import ulm_pkg::*;
#(
    parameter int MIN_NIBBLE = NUM_GROUPS + 1  // fewest crossings of a nibble
) (
    input logic                                      clk,
    input logic                                      hold_phase,    // stretch the free phase
    input logic                                      skip_phase,    // leave out the free phase
    input logic                                      boundary,      // open a nibble at the next crossing
    input logic                                      nibble_start,  // the nibble opened is a discard restart
    input logic                                      stop,          // stop the run at the next crossing
    input logic                                      start,         // start the run at the next crossing
    input logic                                      arrive,        // deliver the crossing's counts now
    input logic [      NUM_GROUPS-1:0][HITCNT_W-1:0] oot,
    input logic [$clog2(NUM_GROUPS)-1:0]             watch_group    // sampled during reset
);

  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int XFER_PHASE = 10;
  localparam int ADD_PHASE = 2;
  localparam int HANDOVER_PHASE = 5;
  localparam int SEND_PHASE = HANDOVER_PHASE + 1;
  localparam int COUNT_W = $clog2(MIN_NIBBLE + 1);
  localparam int SINCE_W = 6;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  // RESET
  logic [1:0] reset_count = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end

  assign rst_n = (reset_count == 2'd3);

  // PHASE
  // The crossing state below changes on the edge into phase 0, so that it describes the crossing
  // that starts with xing.
  logic [PHASE_W-1:0] phase;
  logic [PHASE_W-1:0] phase_next;
  logic               xing;
  logic               starting;

  always_comb begin
    if (phase == PHASE_W'(FREE_PHASE)) phase_next = hold_phase ? phase : '0;
    else if ((phase == PHASE_W'(FREE_PHASE - 1)) && skip_phase) phase_next = '0;
    else phase_next = phase + PHASE_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) phase <= PHASE_W'(FREE_PHASE);
    else phase <= phase_next;
  end

  assign xing = rst_n && (phase == '0);
  assign starting = rst_n && (phase_next == '0);

  // CROSSING CONTEXT
  // A nibble lasts at least MIN_NIBBLE crossings, as a restart orbit holds a hand-over. A run
  // stops only then, and every run starts with a discard restart. since counts the crossings
  // from the first crossing of the nibble last opened.
  ulm_ctx_t                   ctx;
  logic                       opened;        // a nibble was opened since reset
  logic     [    COUNT_W-1:0] count;         // crossings of the running nibble, saturating
  logic     [    SINCE_W-1:0] since;
  logic                       ended_send;    // the nibble before the last opened one is handed over
  logic                       ended_bank;
  logic     [     NTAG_W-1:0] ended_tag;
  logic                       nibble_done;
  logic                       open_now;

  assign nibble_done = (32'(count) >= MIN_NIBBLE);
  assign open_now = ctx.run ? (nibble_done && boundary && !stop) : start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx    <= '0;
      opened <= 1'b0;
      count  <= '0;
      since  <= SINCE_MAX;
    end else if (starting) begin
      if (since != SINCE_MAX) since <= since + SINCE_W'(1);
      if (ctx.run && nibble_done && stop) begin
        ctx.run <= 1'b0;
      end else if (open_now) begin
        opened      <= 1'b1;
        since       <= '0;
        count       <= COUNT_W'(1);
        ctx.run     <= 1'b1;
        ctx.tag     <= ctx.tag + NTAG_W'(1);
        ctx.restart <= 1'b1;
        ctx.discard <= !ctx.run || nibble_start;
        ended_send  <= ctx.run && !nibble_start;
        ended_bank  <= ctx.tag[0];
        ended_tag   <= ctx.tag;
      end else if (ctx.run && !nibble_done) begin
        count <= count + COUNT_W'(1);
      end
    end
  end

  // CROSSING COUNTS
  // The counts of every crossing arrive once, in any phase from 1 to the transfer phase.
  logic arrived;
  logic arrival;

  assign arrival = rst_n && !arrived && (phase != '0) && (phase <= PHASE_W'(XFER_PHASE)) &&
      (arrive || (phase == PHASE_W'(XFER_PHASE)));

  always_ff @(posedge clk) begin
    if (!rst_n) arrived <= 1'b1;
    else if (starting) arrived <= 1'b0;
    else if (arrival) arrived <= 1'b1;
  end

  ulm_ctx_if ctx_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_bkg_if bkg ();
  ulm_brdo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();

  always_comb begin
    ctx_bus.phase       = phase;
    ctx_bus.xing        = xing;
    ctx_bus.ctx         = ctx;
    ctx_bus.soft_reset  = 1'b0;
    cfg_bus.cfg         = '0;
    cfg_bus.cfg.sec_bkg = 1'b1;
    cfg_bus.ctrl        = '0;
    bkg.valid           = arrival;
    bkg.ctx             = ctx;
    bkg.oot             = oot;
    for (int g = 0; g < NUM_GROUPS; g++) bkg.check[g] = ^oot[g];
  end

  ulm_bkg_count dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (bkg),
      .rdo  (rdo),
      .err  (err),
      .stat (stat)
  );

  // WATCHED GROUP
  logic [GROUP_W-1:0] watched_group;

  always_ff @(posedge clk) begin
    if (!rst_n) watched_group <= watch_group;
  end

  // CROSSING STAGES
  // A taken crossing waits from its arrival to the transfer phase and is then active until the
  // next transfer, when its count is added.
  typedef struct packed {
    logic               valid;
    logic [NTAG_W-1:0]  tag;
    logic               first;
    logic [HITCNT_W-1:0] count;  // of the watched group
  } stage_t;

  stage_t arriving;
  stage_t waiting;
  stage_t active;
  logic   take;
  logic   transfer;

  assign take = arrival && ctx.run;
  assign transfer = (phase == PHASE_W'(XFER_PHASE));

  always_comb begin
    arriving.valid = 1'b1;
    arriving.tag   = ctx.tag;
    arriving.first = (since == '0);
    arriving.count = oot[watched_group];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting.valid <= 1'b0;
      active.valid  <= 1'b0;
    end else if (transfer) begin
      waiting.valid <= 1'b0;
      active        <= take ? arriving : waiting;
    end else if (take) begin
      waiting <= arriving;
    end
  end

  // SHADOW SUMS
  // The watched group's sum of each bank: the counts of the bank's nibble, saturating, added
  // when the unit adds them. A bank is live from its nibble's first crossing until its sum has
  // been handed over, and cleared from then until its next first crossing.
  logic [BKG_W-1:0] shadow [2];
  logic             live   [2];
  logic             cleared[2];
  logic             add_now;
  logic             clear_now;
  logic [  BKG_W:0] total;

  assign add_now = active.valid && (phase == PHASE_W'(ADD_PHASE));
  assign clear_now = opened && (since == SINCE_W'(watched_group) + SINCE_W'(1)) &&
      (phase == PHASE_W'(HANDOVER_PHASE));
  assign total = (active.first ? '0 : {1'b0, shadow[active.tag[0]]}) + (BKG_W + 1)'(active.count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live[0]    <= 1'b0;
      live[1]    <= 1'b0;
      cleared[0] <= 1'b0;
      cleared[1] <= 1'b0;
    end else begin
      if (add_now) begin
        shadow[active.tag[0]]  <= total[BKG_W] ? BKG_POISON : total[BKG_W-1:0];
        live[active.tag[0]]    <= 1'b1;
        cleared[active.tag[0]] <= 1'b0;
      end
      if (clear_now) begin
        live[ended_bank]    <= 1'b0;
        cleared[ended_bank] <= 1'b1;
      end
    end
  end

  // HAND-OVER
  // Group g of the ended nibble leaves in phase 6 of the (g + 1)-th crossing after the first
  // crossing of the new nibble.
  logic watched_out;
  logic watched_due;

  assign watched_out = rdo.valid && (rdo.group == watched_group);
  assign watched_due = opened && ended_send && (phase == PHASE_W'(SEND_PHASE)) &&
      (since == SINCE_W'(watched_group) + SINCE_W'(1));

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) assume (oot[g] <= HITCNT_W'(PORT_CHANNELS));
    end
  end

  // Deferred assertions, taken in their own cycle, as in the accumulator's harness
  always_comb begin
    if (rst_n) begin
      // exactly one hand-over of the group per ended nibble that is not abandoned
      `ULM_BKG_CONTROL_CHECK (watched_out == watched_due);
      if (watched_out) `ULM_BKG_CONTROL_CHECK (rdo.tag == ended_tag);
      // the sum of the ended nibble's counts, with its parity
      if (watched_out)
        `ULM_BKG_DATA_CHECK ((rdo.sum == shadow[ended_bank]) && (rdo.parity == ^shadow[ended_bank]));
      // a bank reads 0 after its hand-over
      for (int b = 0; b < 2; b++) begin
        if (cleared[b])
          `ULM_BKG_DATA_CHECK ((dut.sum[b][watched_group] == '0) && !dut.sum_parity[b][watched_group]);
      end
    end
  end

  // INDUCTION INVARIANTS
  // Facts of the harness and of the unit's pipeline that let the proof close without walking a
  // whole nibble.
`ifdef FORMAL
  always_comb begin
    if (!rst_n && (reset_count != '0)) assume (watch_group == watched_group);
  end

  // Each data task takes the watched group from one quarter of the groups.
`ifdef ULM_PROOF_QUARTER
  always_comb assume (watched_group[GROUP_W-1:GROUP_W-2] == 2'(`ULM_PROOF_QUARTER));
`endif

  logic [SINCE_W-1:0] group_step;  // the crossing in which the watched group is handed over

  assign group_step = SINCE_W'(watched_group) + SINCE_W'(1);

  always_comb begin
    if (rst_n) begin
      // harness
      `ULM_BKG_CONTROL_CHECK (phase <= PHASE_W'(FREE_PHASE));
      if (phase == PHASE_W'(FREE_PHASE)) `ULM_BKG_CONTROL_CHECK (arrived);
      if (phase <= PHASE_W'(1)) `ULM_BKG_CONTROL_CHECK (!arrived);
      if (!opened) `ULM_BKG_CONTROL_CHECK (since == SINCE_MAX);
      if (!opened)
        `ULM_BKG_CONTROL_CHECK (!ctx.run && !live[0] && !live[1] && !cleared[0] && !cleared[1]);
      if (ctx.run) `ULM_BKG_CONTROL_CHECK ((count != '0) && (32'(count) <= MIN_NIBBLE));
      if (ctx.run && !nibble_done) `ULM_BKG_CONTROL_CHECK (since == SINCE_W'(count - COUNT_W'(1)));
      if (ctx.run && nibble_done) `ULM_BKG_CONTROL_CHECK (since >= SINCE_W'(MIN_NIBBLE - 1));
      if (opened && !ctx.run) `ULM_BKG_CONTROL_CHECK (since >= SINCE_W'(MIN_NIBBLE));
      if (opened && (since < SINCE_W'(MIN_NIBBLE))) `ULM_BKG_CONTROL_CHECK (ctx.run);
      if (opened) `ULM_BKG_CONTROL_CHECK (ended_bank != ctx.tag[0]);
      if (opened) `ULM_BKG_CONTROL_CHECK (ended_tag == ctx.tag - NTAG_W'(1));
      if (opened) `ULM_BKG_CONTROL_CHECK (ctx.discard == !ended_send);

      // stages of the harness
      if (waiting.valid) begin
        `ULM_BKG_CONTROL_CHECK (arrived && (phase >= PHASE_W'(2)) && (phase <= PHASE_W'(XFER_PHASE)));
        `ULM_BKG_CONTROL_CHECK (ctx.run && (waiting.tag == ctx.tag) && (waiting.first == (since == '0)));
      end
      if (active.valid) begin
        `ULM_BKG_CONTROL_CHECK (opened);
        if (active.first) begin
          `ULM_BKG_CONTROL_CHECK (active.tag == ctx.tag);
          `ULM_BKG_CONTROL_CHECK (((since == '0) && (phase == PHASE_W'(FREE_PHASE))) ||
                                  ((since == SINCE_W'(1)) && (phase <= PHASE_W'(XFER_PHASE))));
        end else begin
          `ULM_BKG_CONTROL_CHECK ((active.tag == ctx.tag) ||
                                  ((since == '0) && (phase <= PHASE_W'(XFER_PHASE)) &&
                                   (active.tag == ctx.tag - NTAG_W'(1))));
          `ULM_BKG_CONTROL_CHECK ((since != '0) || (phase <= PHASE_W'(XFER_PHASE)));
          `ULM_BKG_CONTROL_CHECK (!((since == SINCE_W'(1)) && (phase <= PHASE_W'(XFER_PHASE))));
        end
        if (active.tag != ctx.tag) `ULM_BKG_CONTROL_CHECK (live[active.tag[0]]);
        if ((active.tag == ctx.tag) && !active.first) `ULM_BKG_CONTROL_CHECK (live[ctx.tag[0]]);
      end
      // the first crossing of a nibble is always taken
      if (opened && (since == '0) && arrived && (phase >= PHASE_W'(2)) &&
          (phase <= PHASE_W'(XFER_PHASE)))
        `ULM_BKG_CONTROL_CHECK (waiting.valid);
      if (opened && (((since == '0) && (phase == PHASE_W'(FREE_PHASE))) ||
                     ((since == SINCE_W'(1)) && (phase <= PHASE_W'(XFER_PHASE)))))
        `ULM_BKG_CONTROL_CHECK (active.valid && active.first);

      // nibble tracking
      if (!opened) `ULM_BKG_CONTROL_CHECK (!dut.track.seen);
      if (opened && !((since == '0) && !arrived)) `ULM_BKG_CONTROL_CHECK (dut.track.seen);
      if (opened && ended_send) `ULM_BKG_CONTROL_CHECK (dut.track.seen);
      if (dut.track.seen) begin
        if ((since == '0) && !arrived) `ULM_BKG_CONTROL_CHECK (dut.track.tag == ctx.tag - NTAG_W'(1));
        else `ULM_BKG_CONTROL_CHECK (dut.track.tag == ctx.tag);
      end

      // voted state agrees with itself and with the harness
      `ULM_BKG_CONTROL_CHECK (!dut.drop_old);
      `ULM_BKG_CONTROL_CHECK ((dut.u_drop.copy_q[0] == dut.u_drop.copy_q[1]) &&
                              (dut.u_drop.copy_q[0] == dut.u_drop.copy_q[2]));
      `ULM_BKG_CONTROL_CHECK ((dut.u_track.copy_q[0] == dut.u_track.copy_q[1]) &&
                              (dut.u_track.copy_q[0] == dut.u_track.copy_q[2]));
      `ULM_BKG_CONTROL_CHECK ((dut.u_pend.copy_q[0] == dut.u_pend.copy_q[1]) &&
                              (dut.u_pend.copy_q[0] == dut.u_pend.copy_q[2]));
      `ULM_BKG_CONTROL_CHECK ((dut.u_act.copy_q[0] == dut.u_act.copy_q[1]) &&
                              (dut.u_act.copy_q[0] == dut.u_act.copy_q[2]));
      `ULM_BKG_CONTROL_CHECK ((dut.u_handover.copy_q[0] == dut.u_handover.copy_q[1]) &&
                              (dut.u_handover.copy_q[0] == dut.u_handover.copy_q[2]));
      `ULM_BKG_CONTROL_CHECK ((dut.u_sent.copy_q[0] == dut.u_sent.copy_q[1]) &&
                              (dut.u_sent.copy_q[0] == dut.u_sent.copy_q[2]));
      `ULM_BKG_CONTROL_CHECK ((dut.u_event.copy_q[0] == dut.u_event.copy_q[1]) &&
                              (dut.u_event.copy_q[0] == dut.u_event.copy_q[2]));

      // pending and active crossing
      `ULM_BKG_CONTROL_CHECK (dut.pend.valid == waiting.valid);
      `ULM_BKG_CONTROL_CHECK (dut.act.valid == active.valid);
      if (waiting.valid) begin
        `ULM_BKG_CONTROL_CHECK ((dut.pend.tag == waiting.tag) && (dut.pend.first == waiting.first));
        `ULM_BKG_DATA_CHECK ((dut.pend_values.oot[watched_group] == waiting.count) &&
                             (dut.pend_values.check[watched_group] == ^waiting.count));
        if (waiting.first) `ULM_BKG_CONTROL_CHECK (dut.pend.send == ended_send);
        if (waiting.first && ended_send) `ULM_BKG_CONTROL_CHECK (dut.pend.prev_tag == ended_tag);
      end
      if (active.valid) begin
        `ULM_BKG_CONTROL_CHECK ((dut.act.tag == active.tag) && (dut.act.first == active.first));
        `ULM_BKG_DATA_CHECK ((dut.act_values.oot[watched_group] == active.count) &&
                             (dut.act_values.check[watched_group] == ^active.count));
        if (active.first) `ULM_BKG_CONTROL_CHECK (dut.act.send == ended_send);
        if (active.first && ended_send) `ULM_BKG_CONTROL_CHECK (dut.act.prev_tag == ended_tag);
      end

      // hand-over state: started in phase 2 of the crossing after the first crossing, one
      // group in phase 5 of each crossing after that
      `ULM_BKG_CONTROL_CHECK (dut.handover.active ==
          (opened && (((since == SINCE_W'(1)) && (phase > PHASE_W'(ADD_PHASE))) ||
                      ((since >= SINCE_W'(2)) && (since <= SINCE_W'(NUM_GROUPS - 1))) ||
                      ((since == SINCE_W'(NUM_GROUPS)) && (phase <= PHASE_W'(HANDOVER_PHASE))))));
      if (dut.handover.active) begin
        `ULM_BKG_CONTROL_CHECK ((dut.handover.send == ended_send) && (dut.handover.bank == ended_bank));
        if (ended_send) `ULM_BKG_CONTROL_CHECK (dut.handover.tag == ended_tag);
        if (phase <= PHASE_W'(HANDOVER_PHASE))
          `ULM_BKG_CONTROL_CHECK (dut.handover.group == GROUP_W'(since - SINCE_W'(1)));
        else `ULM_BKG_CONTROL_CHECK (dut.handover.group == GROUP_W'(since));
      end
      `ULM_BKG_CONTROL_CHECK (dut.sent.valid ==
          (opened && ended_send && (phase == PHASE_W'(SEND_PHASE)) && (since >= SINCE_W'(1)) &&
           (since <= SINCE_W'(NUM_GROUPS))));
      if (dut.sent.valid) begin
        `ULM_BKG_CONTROL_CHECK ((dut.sent.group == GROUP_W'(since - SINCE_W'(1))) &&
                                (dut.sent.tag == ended_tag));
        `ULM_BKG_CONTROL_CHECK (dut.sent_parity == ^dut.sent_sum);
        if (since == group_step)
          `ULM_BKG_DATA_CHECK ((dut.sent_sum == shadow[ended_bank]) &&
                               (dut.sent_parity == ^shadow[ended_bank]));
      end

      // watched sums
      for (int b = 0; b < 2; b++) begin
        `ULM_BKG_CONTROL_CHECK (!(live[b] && cleared[b]));
        if (live[b])
          `ULM_BKG_DATA_CHECK ((dut.sum[b][watched_group] == shadow[b]) &&
                               (dut.sum_parity[b][watched_group] == ^shadow[b]));
      end
      if (opened && ended_send && ((since < group_step) ||
                                   ((since == group_step) && (phase <= PHASE_W'(HANDOVER_PHASE)))))
        `ULM_BKG_CONTROL_CHECK (live[ended_bank]);
      if (opened && ((since > group_step) ||
                     ((since == group_step) && (phase > PHASE_W'(HANDOVER_PHASE)))))
        `ULM_BKG_CONTROL_CHECK (!live[ended_bank] && cleared[ended_bank]);
      if (opened && (since >= SINCE_W'(1)) && ((since > SINCE_W'(1)) || (phase > PHASE_W'(ADD_PHASE))))
        `ULM_BKG_CONTROL_CHECK (live[ctx.tag[0]]);

      // events and the bound checker's tallies
      if (dut.event_q.raise)
        `ULM_BKG_CONTROL_CHECK ((phase == PHASE_W'(ADD_PHASE + 1)) || (phase == PHASE_W'(SEND_PHASE)));
      if ((phase >= PHASE_W'(1)) && (phase <= PHASE_W'(SEND_PHASE)))
        `ULM_BKG_CONTROL_CHECK (!dut.u_checker.sum_seen);
      if (opened && ended_send && (since >= SINCE_W'(2)) && (since <= SINCE_W'(NUM_GROUPS)) &&
          (phase <= PHASE_W'(SEND_PHASE)))
        `ULM_BKG_CONTROL_CHECK (dut.u_checker.sent_before &&
                                (dut.u_checker.last_group == GROUP_W'(since - SINCE_W'(2))));
      if (opened && ended_send && (since >= SINCE_W'(1)) && (since <= SINCE_W'(NUM_GROUPS)) &&
          (phase > PHASE_W'(SEND_PHASE)))
        `ULM_BKG_CONTROL_CHECK (dut.u_checker.sent_before &&
                                (dut.u_checker.last_group == GROUP_W'(since - SINCE_W'(1))));
      if (dut.handover.active) begin
        if (phase == '0)
          `ULM_BKG_CONTROL_CHECK (32'(dut.u_checker.handover_crossings) == 32'(since) - 2);
        else `ULM_BKG_CONTROL_CHECK (32'(dut.u_checker.handover_crossings) == 32'(since) - 1);
      end else begin
        `ULM_BKG_CONTROL_CHECK ((dut.u_checker.handover_crossings == '0) ||
                                ((since == SINCE_W'(NUM_GROUPS)) && (phase == PHASE_W'(SEND_PHASE)) &&
                                 (32'(dut.u_checker.handover_crossings) == NUM_GROUPS - 1)));
      end
    end
  end
`endif

`ifndef FORMAL
  // CONCURRENT FORM FOR THE SIMULATOR
  a_group_handed_over_once :
  assert property (@(posedge clk) disable iff (!rst_n) watched_out == watched_due);

  a_ended_nibble_tag :
  assert property (@(posedge clk) disable iff (!rst_n) watched_out |-> rdo.tag == ended_tag);

  a_ended_nibble_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_out |-> (rdo.sum == shadow[ended_bank]) && (rdo.parity == ^shadow[ended_bank]));

  a_bank0_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      cleared[0] |-> (dut.sum[0][watched_group] == '0) && !dut.sum_parity[0][watched_group]);

  a_bank1_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      cleared[1] |-> (dut.sum[1][watched_group] == '0) && !dut.sum_parity[1][watched_group]);

  // The induction leaves the other groups free, so this one is checked in the simulator only.
  a_no_event_on_clean_sums :
  assert property (@(posedge clk) disable iff (!rst_n) !err.valid);
`endif

endmodule
