// Histogram banks with read-modify-write, SECDED and read-and-restart.
module ulm_hist_acc (
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_grp_if.dst in,
    ulm_rdo_if.src rdo,
    ulm_err_if.src err,
    ulm_stat_if.acc stat,
    ulm_bist_if.ram bist
);
  import ulm_pkg::*;

  localparam int XFER_PHASE = 10;  // last phase of a crossing's bank work
  localparam int BANK_PHASE_STEP = 2;
  localparam int START_PHASE = 1;  // one phase ahead of the first readout word
  localparam int DONE_PHASE = BANK_PHASE_STEP * (NUM_BANKS - 1) + 4;  // after the last word
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int SLOT_AW = $clog2(NUM_SLOTS);

  typedef logic [NUM_PORTS-1:0][GROUPS_PER_PORT-1:0] port_zero_t;
  typedef logic [NUM_PORTS-1:0][GROUPS_PER_PORT-1:0][HITCNT_W-1:0] port_hits_t;

  typedef struct packed {
    logic                 valid;
    logic [BUNCH_W-1:0]   bunch;
    logic [NTAG_W-1:0]    tag;
    logic                 restart;
    logic                 discard;
    logic                 readout_first;    // rdo.start before this crossing's words
    logic                 readout_last;     // rdo.done after this crossing's words
    logic [NUM_PORTS-1:0] readout_flags;    // header of the nibble read out
    logic                 readout_nib_bad;
  } control_t;

  typedef struct packed {
    port_zero_t zero;
    port_hits_t hits;
    port_zero_t check;  // even parity over {hits, zero, check} of each group
  } counts_t;

  typedef struct packed {
    logic                 drop_old;
    logic [NUM_PORTS-1:0] flag_acc;
    logic                 last_nib_bad;
    logic                 last_restart;
  } history_t;

  typedef struct packed {
    logic                 start;
    logic                 done;
    logic                 open;
    logic [NTAG_W-1:0]    tag;
    logic [NUM_PORTS-1:0] flags;
    logic                 nib_bad;
  } header_t;

  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     pend_mismatch;
  logic                     act_mismatch;
  logic                     history_mismatch;
  logic                     header_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // NIBBLE FLAGS AND RESTART HISTORY
  // Held in three copies with the voted value written back every cycle, as is the readout
  // header below, because each of them lives for up to a nibble.
  history_t                 history;
  history_t                 history_next;
  logic                     drop_old;
  logic     [NUM_PORTS-1:0] flag_acc;
  logic                     last_nib_bad;
  logic                     last_restart;

  // INPUT CROSSING
  logic                     take;
  logic                     transfer;
  logic                     first_of_nibble;
  control_t                 incoming;
  counts_t                  incoming_counts;

  assign drop_old = history.drop_old;
  assign flag_acc = history.flag_acc;
  assign last_nib_bad = history.last_nib_bad;
  assign last_restart = history.last_restart;

  assign take = in.valid && in.ctx.run && !ctx.soft_reset && (in.ctx.discard || !drop_old);
  assign transfer = (ctx.phase == PHASE_W'(XFER_PHASE));

  // A restart that does not follow a restart crossing opens a nibble, even if it
  // began away from bunch 0.
  assign first_of_nibble = in.ctx.restart && ((in.ctx.bunch == '0) || !last_restart);

  always_comb begin
    incoming.valid = 1'b1;
    incoming.bunch = in.ctx.bunch;
    incoming.tag = in.ctx.tag;
    incoming.restart = in.ctx.restart || in.ctx.discard;
    incoming.discard = in.ctx.discard;
    incoming.readout_first = first_of_nibble && !in.ctx.discard;
    incoming.readout_last = in.ctx.restart && !in.ctx.discard &&
        ({1'b0, in.ctx.bunch} == (cfg.cfg.orbit_len - LEN_W'(1)));
    incoming.readout_flags = flag_acc;
    incoming.readout_nib_bad = last_nib_bad;
    incoming_counts.zero = in.zero;
    incoming_counts.hits = in.hits;
    incoming_counts.check = in.check;
  end

  // FLAG ACCUMULATION
  // Crossings of the nibble abandoned by a soft reset are still on their way from
  // the group reducer. Drop them until the discard restart arrives.
  always_comb begin
    history_next = history;
    if (ctx.soft_reset) begin
      history_next = '0;
      history_next.drop_old = 1'b1;
    end else begin
      if (in.valid && in.ctx.discard) history_next.drop_old = 1'b0;
      if (take) begin
        history_next.flag_acc = first_of_nibble ? in.port_err : (flag_acc | in.port_err);
        history_next.last_nib_bad = in.ctx.nib_bad;
        history_next.last_restart = in.ctx.restart;
      end
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(history_t))
  ) u_history (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (history_next),
      .q       (history),
      .mismatch(history_mismatch)
  );

  // PENDING AND ACTIVE CROSSING
  // The control of both stages is triplicated, because the banks take their addresses and
  // schedule from it. The counts carry a parity bit per group, checked in the banks.
  control_t pend;
  control_t pend_next;
  control_t act;
  control_t act_next;
  counts_t  pend_counts;
  counts_t  act_counts;

  always_comb begin
    pend_next = pend;
    act_next  = act;
    if (ctx.soft_reset) begin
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
    if (take && !transfer) pend_counts <= incoming_counts;
    if (transfer) act_counts <= take ? incoming_counts : pend_counts;
  end

  // BANKS
  logic       [NUM_BANKS-1:0]              bank_readout;
  logic       [NUM_BANKS-1:0]              bank_port;
  logic       [NUM_BANKS-1:0][BUNCH_W-1:0] bank_bunch;
  ulm_hdata_t [NUM_BANKS-1:0]              bank_data;
  ulm_ecc_e   [NUM_BANKS-1:0]              bank_ecc;
  logic       [NUM_BANKS-1:0]              bank_event;
  ulm_ev_e    [NUM_BANKS-1:0]              bank_event_code;
  logic       [NUM_BANKS-1:0][ NTAG_W-1:0] bank_event_tag;
  logic       [NUM_BANKS-1:0]              bank_busy;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    ulm_hist_bank #(
        .READ_PHASE(BANK_PHASE_STEP * b)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (ctx.soft_reset),
        .phase          (ctx.phase),
        .xing_valid     (act.valid),
        .xing_restart   (act.restart),
        .xing_discard   (act.discard),
        .xing_tag       (act.tag),
        .xing_bunch     (act.bunch),
        .next_valid     (act_next.valid),
        .next_discard   (act_next.discard),
        .next_slot      (act_next.bunch[SLOT_AW-1:0]),
        .zero           (act_counts.zero[PORTS_PER_BANK*b+:PORTS_PER_BANK]),
        .hits           (act_counts.hits[PORTS_PER_BANK*b+:PORTS_PER_BANK]),
        .check          (act_counts.check[PORTS_PER_BANK*b+:PORTS_PER_BANK]),
        .word_readout   (bank_readout[b]),
        .word_port      (bank_port[b]),
        .word_bunch     (bank_bunch[b]),
        .word_data      (bank_data[b]),
        .word_ecc       (bank_ecc[b]),
        .word_event     (bank_event[b]),
        .word_event_code(bank_event_code[b]),
        .word_event_tag (bank_event_tag[b]),
        .busy           (bank_busy[b]),
        .bist           (bist.cmd),
        .bist_fail      (bist.fail[b])
    );
  end

  // READOUT
  // The header is taken from the crossing that opens the readout and held until
  // the next one. The next nibble's restart can arrive while the last words of
  // this readout are still in the banks.
  logic                 open_readout;
  logic                 start_q;
  logic                 done_q;
  logic                 readout_open;
  logic    [NTAG_W-1:0] header_tag;
  header_t              header;
  header_t              header_next;

  assign open_readout = act.valid && act.readout_first && (ctx.phase == PHASE_W'(START_PHASE - 1));

  always_comb begin
    header_next = header;
    if (ctx.soft_reset) begin
      header_next = '0;
    end else begin
      header_next.start = open_readout;
      header_next.done  = act.valid && act.readout_last && (ctx.phase == PHASE_W'(DONE_PHASE - 1));
      if (header.start) header_next.open = 1'b1;
      else if (header.done) header_next.open = 1'b0;
      if (open_readout) begin
        header_next.tag     = prev_tag(act.tag);
        header_next.flags   = act.readout_flags;
        header_next.nib_bad = act.readout_nib_bad;
      end
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(header_t))
  ) u_header (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (header_next),
      .q       (header),
      .mismatch(header_mismatch)
  );

  assign start_q = header.start;
  assign done_q = header.done;
  assign readout_open = header.open;
  assign header_tag = header.tag;

  assign rdo.start = start_q;
  assign rdo.tag = header_tag;
  assign rdo.port_flags = header.flags;
  assign rdo.nib_bad = header.nib_bad;
  assign rdo.done = done_q;

  always_comb begin
    rdo.valid = 1'b0;
    rdo.bunch = '0;
    rdo.port  = '0;
    rdo.word  = '0;
    rdo.ecc   = ECC_OK;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_readout[b]) begin
        rdo.valid = 1'b1;
        rdo.bunch = bank_bunch[b];
        rdo.port  = PORT_W'(PORTS_PER_BANK * b) | PORT_W'(bank_port[b]);
        rdo.word  = bank_data[b];
        rdo.ecc   = bank_ecc[b];
      end
    end
  end

  // EVENTS
  // Bank reads are staggered one word per cycle, so at most one bank raises an
  // event in a cycle and a single output register is enough. It is kept in three copies, and
  // every event names its port and bunch in a, so only those bits are held.
  typedef struct packed {
    logic               valid;
    ulm_ev_e            code;
    logic [NTAG_W-1:0]  tag;
    logic [PORT_W-1:0]  port;
    logic [BUNCH_W-1:0] bunch;
  } event_t;

  logic   event_valid;
  event_t event_q;
  event_t event_next;
  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   event_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    event_next       = event_q;
    event_next.valid = |bank_event;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_event[b]) begin
        event_next.code  = bank_event_code[b];
        event_next.tag   = bank_event_tag[b];
        event_next.port  = PORT_W'(PORTS_PER_BANK * b) | PORT_W'(bank_port[b]);
        event_next.bunch = bank_bunch[b];
      end
    end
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

  assign event_valid = event_q.valid;

  always_comb begin
    err.valid   = event_q.valid;
    err.ev      = '0;
    err.ev.code = event_q.code;
    err.ev.tag  = event_q.tag;
    err.ev.a    = 32'({event_q.port, event_q.bunch});
  end

  // STATUS
  assign stat.acc_idle = !pend.valid && !act.valid && !(|bank_busy) && !readout_open &&
      !start_q && !event_valid;

endmodule
