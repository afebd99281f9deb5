// Per-nibble error maps, status counters and the RAM self-test sequencer.
module ulm_err_mgr (
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_err_if.dst err_seq,
    ulm_err_if.dst err_prx,
    ulm_err_if.dst err_acc,
    ulm_err_if.dst err_mu,
    ulm_err_if.dst err_ag,
    ulm_err_if.dst err_fmt,
    ulm_rcv_if.em rcv_mu,
    ulm_rcv_if.em rcv_ag,
    ulm_rcv_if.em rcv_fmt,
    output logic recovery_pending,
    ulm_map_if.em map,
    ulm_stat_if.em stat,
    ulm_bist_if.ctl bist_prx,
    ulm_bist_if.ctl bist_acc,
    ulm_bist_if.ctl bist_fmt,
    ulm_bist_if.ctl bist_rf
);
  import ulm_pkg::*;

  localparam int NUM_UNITS = 6;  // event interfaces of the units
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
  logic               boundary;
  logic               pending;
  logic               pending_next;
  logic               reinit_q;
  logic               reinit_hold;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               pending_mismatch;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q   <= 1'b0;
      reinit_q    <= 1'b0;
      reinit_hold <= 1'b0;
      rcv_seen    <= '0;
    end else begin
      if (ctx.xing) restart_q <= ctx.ctx.restart;
      reinit_q    <= boundary && pending;
      reinit_hold <= reinit_q;
      rcv_seen    <= rcv_fault;
    end
  end

  assign rcv_mu.reinit    = reinit_q;
  assign rcv_ag.reinit    = reinit_q;
  assign rcv_fmt.reinit   = reinit_q;
  assign recovery_pending = pending;

  // EVENT STAGE
  // Each fault counts once, when it rises. A fault that rises while a recovery is already pending is
  // not counted, because it is most often a unit starved by the first fault, and the reinit clears it
  // with the others.
  logic       [NUM_SOURCES-1:0] source_valid;
  ulm_event_t [NUM_SOURCES-1:0] source_ev;
  logic       [NUM_SOURCES-1:0] ev_valid;
  logic       [NUM_SOURCES-1:0] map_valid;
  ulm_event_t [NUM_SOURCES-1:0] ev;
  logic                         soft_reset_q;
  ulm_event_t [    NUM_RCV-1:0] rcv_ev;
  ulm_event_t                   map_ev;
  logic                         map_bad;
  logic       [            3:0] map_bad_word;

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
        a: {UNIT_EM, MAP_FIELD, 20'd0, map_bad_word},
        b: 32'd0
    };
  end

  assign source_valid = {
    map_req_q && map_bad,
    rcv_fault & ~rcv_seen & {NUM_RCV{!pending}},
    err_fmt.valid,
    err_ag.valid,
    err_mu.valid,
    err_acc.valid,
    err_prx.valid,
    err_seq.valid
  };
  assign source_ev = {
    map_ev, rcv_ev, err_fmt.ev, err_ag.ev, err_mu.ev, err_acc.ev, err_prx.ev, err_seq.ev
  };

  // The hand-over marks a map that failed its parity itself, so that event is only counted.
  assign map_valid = {1'b0, source_valid[NUM_SOURCES-2:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_valid     <= '0;
      ev           <= '0;
      soft_reset_q <= 1'b0;
    end else begin
      ev_valid     <= source_valid;
      ev           <= source_ev;
      soft_reset_q <= ctx.soft_reset;
    end
  end

  // MAPS
  ulm_map_t                merged         [NUM_MAPS];
  logic     [NUM_MAPS-1:0] stored_bad;
  logic     [         3:0] stored_bad_word[NUM_MAPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_req_q <= 1'b0;
      map_tag_q <= '0;
    end else begin
      map_req_q <= map.req;
      if (map.req) map_tag_q <= map.tag;
    end
  end

  for (genvar t = 0; t < NUM_MAPS; t++) begin : g_map
    ulm_err_map #(
        .NUM_SOURCES(NUM_SOURCES),
        .TAG        (NTAG_W'(t))
    ) u_map (
        .clk     (clk),
        .rst_n   (rst_n),
        .flush   (soft_reset_q),
        .take    (map_req_q && (map_tag_q == NTAG_W'(t))),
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
  ulm_map_t handed;

  always_comb begin
    handed           = merged[map_tag_q];
    handed.w7.parity = merged[map_tag_q].w7.parity || map_bad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map.ack <= 1'b0;
      map.map <= '0;
    end else begin
      map.ack <= map_req_q;
      if (map_req_q) map.map <= handed;
    end
  end

  // BLOCK COUNTERS
  logic [INC_W-1:0] code_inc[NUM_CODES];
  logic [COUNT_W-1:0] block_count[NUM_CODES];

  function automatic logic [INC_W-1:0] code_hits(input logic [CODE_W-1:0] code);
    logic [INC_W-1:0] hits;
    hits = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (ev_valid[s] && (ev[s].code == code)) hits = hits + INC_W'(1);
    end
    return hits;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_CODES; k++) code_inc[k] <= '0;
    end else begin
      for (int k = 0; k < NUM_CODES; k++) code_inc[k] <= code_hits(CODE_W'(k));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.ctrl.clear_counters) begin
      for (int k = 0; k < NUM_CODES; k++) block_count[k] <= '0;
    end else begin
      for (int k = 0; k < NUM_CODES; k++) begin
        block_count[k] <= add_sat32(block_count[k], code_inc[k]);
      end
    end
  end

  function automatic logic [COUNT_W-1:0] add_sat32(input logic [COUNT_W-1:0] value,
                                                   input logic [INC_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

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
  (* keep = "yes" *)ulm_bist_t bist_fmt_q;
  (* keep = "yes" *)ulm_bist_t bist_rf_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_prx_q <= '0;
      bist_acc_q <= '0;
      bist_fmt_q <= '0;
      bist_rf_q  <= '0;
    end else begin
      bist_prx_q <= march_cmd;
      bist_acc_q <= march_cmd;
      bist_fmt_q <= march_cmd;
      bist_rf_q  <= march_cmd;
    end
  end

  assign bist_prx.cmd = bist_prx_q;
  assign bist_acc.cmd = bist_acc_q;
  assign bist_fmt.cmd = bist_fmt_q;
  assign bist_rf.cmd = bist_rf_q;

  assign stat.em_selftest_busy = march_busy;
  assign stat.em_selftest_done = march_done;
  assign stat.em_selftest_fail = 32'({
    bist_rf.fail[2:0], bist_fmt.fail[1:0], bist_acc.fail[3:0], bist_prx.fail[7:0]
  });

endmodule
