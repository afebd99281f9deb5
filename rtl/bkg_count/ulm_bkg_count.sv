// Out-of-time background sums per group, two banks by nibble tag, handed over in the restart orbit.
module ulm_bkg_count (
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_bkg_if.dst in,
    ulm_brdo_if.src rdo,
    ulm_err_if.src err,
    ulm_stat_if.bkg stat
);
  import ulm_pkg::*;

  localparam int XFER_PHASE = 10;  // same transfer phase as the auxiliary histogram
  localparam int ADD_PHASE = 2;
  // The sum read here leaves in the next cycle, after the slot claim of the readout.
  localparam int HANDOVER_PHASE = 5;
  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam logic [3:0] FIELD_ADD = 4'd1;
  localparam logic [3:0] FIELD_HANDOVER = 4'd2;
  localparam logic POISON_PARITY = ^BKG_POISON;

  typedef struct packed {
    logic              valid;
    logic [NTAG_W-1:0] tag;
    logic [NTAG_W-1:0] prev_tag;  // tag of the run crossing before
    logic              first;     // first crossing of its nibble
    logic              send;      // the other bank holds an ended nibble
  } control_t;

  typedef struct packed {
    logic [NUM_GROUPS-1:0][HITCNT_W-1:0] oot;
    logic [NUM_GROUPS-1:0]               check;
  } values_t;

  typedef struct packed {
    logic              seen;  // a run crossing arrived since hardware reset
    logic [NTAG_W-1:0] tag;
  } track_t;

  typedef struct packed {
    logic               active;
    logic               send;   // 0: clear only, after a discard restart
    logic               bank;
    logic [NTAG_W-1:0]  tag;    // ended nibble
    logic [GROUP_W-1:0] group;
  } handover_t;

  typedef struct packed {
    logic               valid;
    logic [NTAG_W-1:0]  tag;
    logic [GROUP_W-1:0] group;
  } sent_t;

  typedef struct packed {
    logic               raise;
    logic               handover;  // field 2, else field 1
    logic [NTAG_W-1:0]  tag;
    logic [GROUP_W-1:0] group;
  } event_t;

  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic drop_mismatch;
  logic track_mismatch;
  logic pend_mismatch;
  logic act_mismatch;
  logic handover_mismatch;
  logic sent_mismatch;
  logic event_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // SOFT-RESET DROP FLAG
  // Crossings of the nibble abandoned by a soft reset are still on their way from the group
  // reducer. They are dropped until the discard restart arrives.
  logic     drop_old;
  logic     drop_next;
  logic     arrival;
  logic     take;
  logic     transfer;
  control_t incoming;
  values_t  incoming_values;
  // Only the tag, the run and discard flags of the crossing are used.
  /* verilator lint_off UNUSEDSIGNAL */
  ulm_ctx_t in_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_ctx = in.ctx;
  assign arrival = in.valid && in_ctx.run && !ctx.soft_reset && (in_ctx.discard || !drop_old);
  assign take = arrival && cfg.cfg.sec_bkg;
  assign transfer = (ctx.phase == PHASE_W'(XFER_PHASE));

  always_comb begin
    drop_next = drop_old;
    if (ctx.soft_reset) drop_next = 1'b1;
    else if (in.valid && in_ctx.discard) drop_next = 1'b0;
  end

  ulm_tmr_reg #(
      .WIDTH(1)
  ) u_drop (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (drop_next),
      .q       (drop_old),
      .mismatch(drop_mismatch)
  );

  // NIBBLE TRACKING
  // Every run crossing is followed, with the section on or off, so that a run started after a
  // run without the section never continues a bank of an earlier run.
  track_t track;
  track_t track_next;

  always_comb begin
    track_next = track;
    if (arrival) begin
      track_next.seen = 1'b1;
      track_next.tag  = in_ctx.tag;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(track_t))
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (track_next),
      .q       (track),
      .mismatch(track_mismatch)
  );

  always_comb begin
    incoming.valid        = 1'b1;
    incoming.tag          = in_ctx.tag;
    incoming.prev_tag     = track.tag;
    incoming.first        = !track.seen || (in_ctx.tag != track.tag);
    incoming.send         = track.seen && !in_ctx.discard;
    incoming_values.oot   = in.oot;
    incoming_values.check = in.check;
  end

  // PENDING AND ACTIVE CROSSING
  // Control in three copies, the counts with their parity bits.
  control_t pend;
  control_t pend_next;
  control_t act;
  control_t act_next;
  values_t  pend_values;
  values_t  act_values;

  always_comb begin
    pend_next = pend;
    act_next  = act;
    if (ctx.soft_reset || !cfg.cfg.sec_bkg) begin
      pend_next.valid = 1'b0;
      act_next.valid  = 1'b0;
    end else if (transfer) begin
      pend_next.valid = 1'b0;
      act_next        = take ? incoming : pend;
    end else if (take) begin
      pend_next = incoming;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_pend (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pend_next),
      .q       (pend),
      .mismatch(pend_mismatch)
  );

  ulm_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_act (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (act_next),
      .q       (act),
      .mismatch(act_mismatch)
  );

  always_ff @(posedge clk) begin
    if (take && !transfer) pend_values <= incoming_values;
    if (transfer) act_values <= take ? incoming_values : pend_values;
  end

  // SUMS
  logic [BKG_W-1:0] sum        [2][NUM_GROUPS];
  logic             sum_parity [2][NUM_GROUPS];

  // ADD
  // A first crossing writes its counts alone and does not read its bank. A failing count or
  // stored sum, or an overflow, writes poison with good parity. Both banks are added side by side
  // and the voted bank selects only the write, because a bank select in front of the adders did
  // not meet the clock at 256 slots.
  logic                                      add_slot;
  logic                                      add_bank;
  logic [1:0][NUM_GROUPS-1:0][BKG_W-1:0]     bank_added;
  logic [1:0][NUM_GROUPS-1:0]                bank_added_parity;
  logic [1:0][NUM_GROUPS-1:0]                bank_fail;
  logic [NUM_GROUPS-1:0]                     add_fail;
  logic [   GROUP_W-1:0]                     add_fail_group;

  assign add_slot = act.valid && cfg.cfg.sec_bkg && (ctx.phase == PHASE_W'(ADD_PHASE));
  assign add_bank = act.tag[0];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic [BKG_W:0] total;

        total = act.first ? (BKG_W + 1)'(act_values.oot[g]) :
            {1'b0, sum[b][g]} + (BKG_W + 1)'(act_values.oot[g]);
        bank_fail[b][g] = (^{act_values.oot[g], act_values.check[g]}) ||
            (!act.first && (^{sum[b][g], sum_parity[b][g]}));
        if (bank_fail[b][g] || total[BKG_W]) begin
          bank_added[b][g]        = BKG_POISON;
          bank_added_parity[b][g] = POISON_PARITY;
        end else begin
          bank_added[b][g]        = total[BKG_W-1:0];
          bank_added_parity[b][g] = ^total[BKG_W-1:0];
        end
      end
    end
  end

  assign add_fail = bank_fail[add_bank];

  always_comb begin
    add_fail_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (add_fail[g]) add_fail_group = GROUP_W'(g);
    end
  end

  // HAND-OVER
  // The first crossing of a nibble starts the hand-over of the other bank, one group in every
  // crossing from then on, whether or not later crossings are taken.
  handover_t              handover;
  handover_t              handover_next;
  logic                   handover_slot;
  logic       [BKG_W-1:0] handover_sum;
  logic                   handover_parity;
  logic                   handover_fail;

  assign handover_slot = handover.active && cfg.cfg.sec_bkg &&
      (ctx.phase == PHASE_W'(HANDOVER_PHASE));
  assign handover_sum = sum[handover.bank][handover.group];
  assign handover_parity = sum_parity[handover.bank][handover.group];
  assign handover_fail = handover.send && (^{handover_sum, handover_parity});

  always_comb begin
    handover_next = handover;
    if (ctx.soft_reset || !cfg.cfg.sec_bkg) begin
      handover_next.active = 1'b0;
    end else if (add_slot && act.first) begin
      handover_next.active = 1'b1;
      handover_next.send   = act.send;
      handover_next.bank   = !act.tag[0];
      handover_next.tag    = act.prev_tag;
      handover_next.group  = '0;
    end else if (handover_slot) begin
      handover_next.group = handover.group + GROUP_W'(1);
      if (handover.group == GROUP_W'(NUM_GROUPS - 1)) handover_next.active = 1'b0;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(handover_t))
  ) u_handover (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (handover_next),
      .q       (handover),
      .mismatch(handover_mismatch)
  );

  // SUM WRITE
  // The add and the hand-over fall in different phases, so a sum has one writer per cycle.
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (add_slot && (add_bank == 1'(b))) begin
          sum[b][g]        <= bank_added[b][g];
          sum_parity[b][g] <= bank_added_parity[b][g];
        end else if (handover_slot && (handover.bank == 1'(b)) &&
                     (handover.group == GROUP_W'(g))) begin
          sum[b][g]        <= '0;
          sum_parity[b][g] <= 1'b0;
        end
      end
    end
  end

  // OUTPUT TO THE FORMATTER
  // A sum that failed its check leaves as poison with good parity. The sum and its parity bit
  // travel as a pair, and the formatter checks them again when it sends the record.
  sent_t            sent;
  sent_t            sent_next;
  logic [BKG_W-1:0] sent_sum;
  logic             sent_parity;

  always_comb begin
    sent_next       = sent;
    sent_next.valid = handover_slot && handover.send && !ctx.soft_reset;
    if (handover_slot) begin
      sent_next.tag   = handover.tag;
      sent_next.group = handover.group;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(sent_t))
  ) u_sent (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (sent_next),
      .q       (sent),
      .mismatch(sent_mismatch)
  );

  always_ff @(posedge clk) begin
    if (handover_slot) begin
      sent_sum    <= handover_fail ? BKG_POISON : handover_sum;
      sent_parity <= handover_fail ? POISON_PARITY : handover_parity;
    end
  end

  assign rdo.valid  = sent.valid;
  assign rdo.tag    = sent.tag;
  assign rdo.group  = sent.group;
  assign rdo.sum    = sent_sum;
  assign rdo.parity = sent_parity;

  // EVENTS
  // The add and the hand-over raise in different phases, so one register carries both.
  event_t event_q;
  event_t event_next;

  always_comb begin
    event_next       = event_q;
    event_next.raise = 1'b0;
    if (add_slot && (|add_fail)) begin
      event_next.raise    = 1'b1;
      event_next.handover = 1'b0;
      event_next.tag      = act.tag;
      event_next.group    = add_fail_group;
    end else if (handover_slot && handover_fail) begin
      event_next.raise    = 1'b1;
      event_next.handover = 1'b1;
      event_next.tag      = handover.tag;
      event_next.group    = handover.group;
    end
    if (ctx.soft_reset) event_next.raise = 1'b0;
  end

  ulm_tmr_reg #(
      .WIDTH($bits(event_t))
  ) u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (event_next),
      .q       (event_q),
      .mismatch(event_mismatch)
  );

  always_comb begin
    err.valid   = event_q.raise;
    err.ev      = '0;
    err.ev.code = EV_PARITY;
    err.ev.tag  = event_q.tag;
    err.ev.a    = {UNIT_BKG, event_q.handover ? FIELD_HANDOVER : FIELD_ADD, 24'(event_q.group)};
  end

  // STATUS
  assign stat.bkg_idle = !pend.valid && !act.valid && !handover.active && !sent.valid &&
      !event_q.raise;

endmodule
