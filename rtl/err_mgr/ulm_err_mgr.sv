// Per-nibble error maps, status counters and the RAM self-test sequencer.
module ulm_err_mgr (
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_err_if.dst err_seq,
    ulm_err_if.dst err_prx,
    ulm_err_if.dst err_acc,
    ulm_err_if.dst err_aux,
    ulm_err_if.dst err_bkg,
    ulm_err_if.dst err_mu,
    ulm_err_if.dst err_ag,
    ulm_err_if.dst err_fmt,
    ulm_rcv_if.em rcv_mu,
    ulm_rcv_if.em rcv_ag,
    ulm_rcv_if.em rcv_fmt,
    output logic recovery_pending,
    output logic [ulm_pkg::NUM_MAPS-1:0] tag_held,  // to the sequencer, voted
    ulm_map_if.em map,
    ulm_stat_if.em stat,
    ulm_bist_if.ctl bist_prx,
    ulm_bist_if.ctl bist_acc,
    ulm_bist_if.ctl bist_aux,
    ulm_bist_if.ctl bist_fmt,
    ulm_bist_if.ctl bist_rf,
    ulm_bist_if.ctl bist_ag
);
  import ulm_pkg::*;

  localparam int NUM_UNITS = 8;  // event interfaces of the units
  localparam int NUM_RCV = 3;  // mu, afterglow, formatter
  localparam int NUM_SOURCES = NUM_UNITS + NUM_RCV + 1;  // and the map parity check
  localparam int NUM_CODES = NUM_EV_CODES;
  localparam int CODE_W = $bits(ulm_ev_e);
  localparam int COUNT_W = 32;
  localparam int INC_W = $clog2(NUM_SOURCES + 1);
  localparam logic [3:0] MAP_FIELD = 4'd1;  // EV_PARITY field of a map word

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // The coefficient store and the delay lines outgrow the histogram banks at small slot counts.
  localparam int MARCH_DEPTH = max_int(max_int(2 * NUM_SLOTS, DELAY_DEPTH), COEF_WORDS);

  // RECOVERY
  // A fault is held by its unit until reinit. The pending flag is triplicated, so one upset
  // neither starts nor loses a recovery. The reinit pulse goes out one cycle after the first
  // crossing of a restart orbit, before any readout word of the new nibble, and at an orbit start
  // outside a run or at a soft reset, so a run that stops still recovers.
  logic [NUM_RCV-1:0] rcv_fault;
  logic               map_req_q;
  logic [ NTAG_W-1:0] map_tag_q;
  logic [NUM_RCV-1:0] rcv_seen;
  logic               restart_q;
  logic               soft_reset_q;
  logic               boundary;
  logic               pending;
  logic               pending_next;
  logic               reinit_q;
  logic               reinit_hold;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               pending_mismatch;
  logic               control_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rcv_fault = {rcv_fmt.fault, rcv_ag.fault, rcv_mu.fault};

  assign boundary = ctx.soft_reset || (ctx.xing && ((ctx.ctx.restart && !restart_q) ||
      (!ctx.ctx.run && (ctx.ctx.bunch == '0))));

  // The unit drops its fault in the cycle after the pulse, so the flag ignores that cycle.
  assign pending_next = (pending && !reinit_q) || ((rcv_fault != '0) && !reinit_q && !reinit_hold);

  ulm_tmr_reg #(
      .WIDTH(1)
  ) u_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pending_next),
      .q       (pending),
      .mismatch(pending_mismatch)
  );

  // CONTROL FLAGS
  // The edge detectors, the reinit pulse, the delayed soft reset and the map request are
  // triplicated too. A flipped soft reset would clear every map, and a flipped request tag would
  // clear the map of a nibble still being counted.
  typedef struct packed {
    logic [NUM_MAPS-1:0] take;  // map_req decoded by tag, registered to keep the decode off the map update
    logic restart;
    logic reinit;
    logic reinit_hold;
    logic [NUM_RCV-1:0] rcv_seen;
    logic soft_reset;
    logic map_req;
    logic [NTAG_W-1:0] map_tag;
  } control_t;

  control_t control_d;
  control_t control_q;

  always_comb begin
    control_d.restart     = ctx.xing ? ctx.ctx.restart : restart_q;
    control_d.reinit      = boundary && pending;
    control_d.reinit_hold = reinit_q;
    control_d.rcv_seen    = rcv_fault;
    control_d.soft_reset  = ctx.soft_reset;
    control_d.map_req     = map.req;
    control_d.map_tag     = map.req ? map.tag : map_tag_q;
    for (int t = 0; t < NUM_MAPS; t++) control_d.take[t] = map.req && (map.tag == NTAG_W'(t));
  end

  ulm_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (control_d),
      .q       (control_q),
      .mismatch(control_mismatch)
  );

  assign restart_q        = control_q.restart;
  assign reinit_q         = control_q.reinit;
  assign reinit_hold      = control_q.reinit_hold;
  assign rcv_seen         = control_q.rcv_seen;
  assign soft_reset_q     = control_q.soft_reset;
  assign map_req_q        = control_q.map_req;
  assign map_tag_q        = control_q.map_tag;

  assign rcv_mu.reinit    = reinit_q;
  assign rcv_ag.reinit    = reinit_q;
  assign rcv_fmt.reinit   = reinit_q;
  assign recovery_pending = pending;

  // EVENT SOURCES
  // Each fault counts once, when it rises. A fault that rises while a recovery is already pending is
  // not counted, because it is most often a unit starved by the first fault, and the reinit clears it
  // with the others.
  logic       [NUM_SOURCES-1:0] source_valid;
  ulm_event_t [NUM_SOURCES-1:0] source_ev;
  logic       [NUM_SOURCES-1:0] map_valid;
  ulm_event_t [    NUM_RCV-1:0] rcv_ev;
  ulm_event_t                   map_ev;
  logic                         map_bad;
  logic       [            4:0] map_bad_word;

  always_comb begin
    rcv_ev[0] = '{
        code: rcv_mu.timeout ? EV_TIMEOUT : EV_ILLEGAL,
        tag: rcv_mu.tag,
        a: 32'(UNIT_MU),
        b: 32'd0
    };
    rcv_ev[1] = '{
        code: rcv_ag.timeout ? EV_TIMEOUT : EV_ILLEGAL,
        tag: rcv_ag.tag,
        a: 32'(UNIT_AG),
        b: 32'd0
    };
    rcv_ev[2] = '{
        code: rcv_fmt.timeout ? EV_TIMEOUT : EV_ILLEGAL,
        tag: rcv_fmt.tag,
        a: 32'(UNIT_FMT),
        b: 32'd0
    };
    map_ev = '{
        code: EV_PARITY,
        tag: map_tag_q,
        a: {UNIT_EM, MAP_FIELD, 19'd0, map_bad_word},
        b: 32'd0
    };
  end

  assign source_valid = {
    map_req_q && map_bad,
    rcv_fault & ~rcv_seen & {NUM_RCV{!pending}},
    err_fmt.valid,
    err_ag.valid,
    err_mu.valid,
    err_bkg.valid,
    err_aux.valid,
    err_acc.valid,
    err_prx.valid,
    err_seq.valid
  };
  assign source_ev = {
    map_ev, rcv_ev, err_fmt.ev, err_ag.ev, err_mu.ev, err_bkg.ev, err_aux.ev, err_acc.ev, err_prx.ev, err_seq.ev
  };

  // The hand-over marks a map that failed its parity itself, so that event is only counted.
  assign map_valid = {1'b0, source_valid[NUM_SOURCES-2:0]};

  // HELD TAGS
  // The formatter's held flags are voted here once more, so the sequencer and the maps see one value.
  logic [NUM_MAPS-1:0] held_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                held_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_tmr_reg #(
      .WIDTH(NUM_MAPS)
  ) u_held (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (map.held),
      .q       (held_q),
      .mismatch(held_mismatch)
  );

  assign tag_held = held_q;

  // MAPS
  ulm_map_t                merged         [NUM_MAPS];
  logic     [NUM_MAPS-1:0] stored_bad;
  logic     [         4:0] stored_bad_word[NUM_MAPS];

  for (genvar t = 0; t < NUM_MAPS; t++) begin : g_map
    ulm_err_map #(
        .NUM_SOURCES(NUM_SOURCES),
        .TAG        (NTAG_W'(t))
    ) u_map (
        .clk     (clk),
        .rst_n   (rst_n),
        .flush   (soft_reset_q),
        .take    (control_q.take[t]),
        .held    (held_q[t]),
        .ev_valid(map_valid),
        .ev      (source_ev),
        .merged  (merged[t]),
        .bad     (stored_bad[t]),
        .bad_word(stored_bad_word[t])
    );
  end

  assign map_bad      = stored_bad[map_tag_q];
  assign map_bad_word = stored_bad_word[map_tag_q];

  // HAND-OVER
  // A map word that fails its parity is handed over as stored, with the parity bit of word 7 set.
  // The output register is triplicated and holds the map until the next request.
  typedef struct packed {
    logic     ack;
    ulm_map_t map;
  } handover_t;

  ulm_map_t  handed;
  handover_t handover_d;
  handover_t handover_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      handover_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    handed           = merged[map_tag_q];
    handed.w7.parity = merged[map_tag_q].w7.parity || map_bad;
    handover_d.ack   = map_req_q;
    handover_d.map   = map_req_q ? handed : handover_q.map;
  end

  ulm_tmr_reg #(
      .WIDTH($bits(handover_t))
  ) u_handover (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (handover_d),
      .q       (handover_q),
      .mismatch(handover_mismatch)
  );

  assign map.ack = handover_q.ack;
  assign map.map = handover_q.map;

  // BLOCK COUNTERS
  // The increments are counted from the sources and registered, and both the increments and the
  // counters are triplicated, so one upset changes no count.
  typedef logic [NUM_CODES-1:0][INC_W-1:0] code_inc_t;
  typedef logic [NUM_CODES-1:0][COUNT_W-1:0] block_count_t;

  code_inc_t    code_inc_d;
  code_inc_t    code_inc;
  block_count_t block_count_d;
  block_count_t block_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         code_inc_mismatch;
  logic         block_count_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [INC_W-1:0] code_hits(input logic [CODE_W-1:0] code);
    logic [INC_W-1:0] hits;
    hits = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (source_valid[s] && (source_ev[s].code == code)) hits = hits + INC_W'(1);
    end
    return hits;
  endfunction

  function automatic logic [COUNT_W-1:0] add_sat32(input logic [COUNT_W-1:0] value,
                                                   input logic [INC_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  always_comb begin
    for (int k = 0; k < NUM_CODES; k++) begin
      code_inc_d[k]    = code_hits(CODE_W'(k));
      block_count_d[k] = cfg.ctrl.clear_counters ? '0 : add_sat32(block_count[k], code_inc[k]);
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(code_inc_t))
  ) u_code_inc (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (code_inc_d),
      .q       (code_inc),
      .mismatch(code_inc_mismatch)
  );

  ulm_tmr_reg #(
      .WIDTH($bits(block_count_t))
  ) u_block_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (block_count_d),
      .q       (block_count),
      .mismatch(block_count_mismatch)
  );

  // Unused codes read zero from a full table to keep every read inside the counter array.
  logic [COUNT_W-1:0] count_table[2**CODE_W];

  for (genvar k = 0; k < 2 ** CODE_W; k++) begin : g_count_table
    if (k < NUM_CODES) begin : g_used
      assign count_table[k] = block_count[k];
    end else begin : g_unused
      assign count_table[k] = '0;
    end
  end

  assign stat.cnt_data = (32'(stat.cnt_addr) < 2 ** CODE_W) ? count_table[CODE_W'(stat.cnt_addr)] : '0;

  // SELF-TEST
  ulm_bist_t march_cmd;
  logic      march_busy;
  logic      march_done;

  ulm_march_test #(
      .DEPTH(MARCH_DEPTH)
  ) u_selftest (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cfg.ctrl.selftest_start && !march_busy),
      .cmd  (march_cmd),
      .busy (march_busy),
      .done (march_done)
  );

  // COMMAND COPIES
  // Every unit gets its own registered copy of the command, kept apart in
  // synthesis, so no single net drives the address mux of every wrapper.
  (* keep = "yes" *)ulm_bist_t bist_prx_q;
  (* keep = "yes" *)ulm_bist_t bist_acc_q;
  (* keep = "yes" *)ulm_bist_t bist_aux_q;
  (* keep = "yes" *)ulm_bist_t bist_fmt_q;
  (* keep = "yes" *)ulm_bist_t bist_rf_q;
  (* keep = "yes" *)ulm_bist_t bist_ag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_prx_q <= '0;
      bist_acc_q <= '0;
      bist_aux_q <= '0;
      bist_fmt_q <= '0;
      bist_rf_q  <= '0;
      bist_ag_q  <= '0;
    end else begin
      bist_prx_q <= march_cmd;
      bist_acc_q <= march_cmd;
      bist_aux_q <= march_cmd;
      bist_fmt_q <= march_cmd;
      bist_rf_q  <= march_cmd;
      bist_ag_q  <= march_cmd;
    end
  end

  assign bist_prx.cmd = bist_prx_q;
  assign bist_acc.cmd = bist_acc_q;
  assign bist_aux.cmd = bist_aux_q;
  assign bist_fmt.cmd = bist_fmt_q;
  assign bist_rf.cmd = bist_rf_q;
  assign bist_ag.cmd = bist_ag_q;

  assign stat.em_selftest_busy = march_busy;
  assign stat.em_selftest_done = march_done;
  assign stat.em_selftest_fail = 32'({
    bist_ag.fail[0],
    bist_fmt.fail[3:2],
    bist_aux.fail[0],
    bist_rf.fail[2:0],
    bist_fmt.fail[1:0],
    bist_acc.fail[3:0],
    bist_prx.fail[7:0]
  });

endmodule
