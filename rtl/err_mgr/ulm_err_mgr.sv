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
    ulm_map_if.em map,
    ulm_stat_if.em stat,
    ulm_bist_if.ctl bist_prx,
    ulm_bist_if.ctl bist_acc,
    ulm_bist_if.ctl bist_fmt,
    ulm_bist_if.ctl bist_rf
);
  import ulm_pkg::*;

  localparam int NUM_SOURCES = 6;
  localparam int NUM_CODES = NUM_EV_CODES;
  localparam int CODE_W = $bits(ulm_ev_e);
  localparam int COUNT_W = 32;
  localparam int INC_W = $clog2(NUM_SOURCES + 1);

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // The coefficient store and the delay lines outgrow the histogram banks at small slot counts.
  localparam int MARCH_DEPTH = max_int(max_int(2 * NUM_SLOTS, DELAY_DEPTH), COEF_WORDS);

  // EVENT STAGE
  logic       [NUM_SOURCES-1:0] source_valid;
  ulm_event_t [NUM_SOURCES-1:0] source_ev;
  logic       [NUM_SOURCES-1:0] ev_valid;
  ulm_event_t [NUM_SOURCES-1:0] ev;
  logic                         soft_reset_q;

  assign source_valid = {
    err_fmt.valid, err_ag.valid, err_mu.valid, err_acc.valid, err_prx.valid, err_seq.valid
  };
  assign source_ev = {err_fmt.ev, err_ag.ev, err_mu.ev, err_acc.ev, err_prx.ev, err_seq.ev};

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
  logic                  map_req_q;
  logic     [NTAG_W-1:0] map_tag_q;
  ulm_map_t              merged    [NUM_MAPS];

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
        .ev_valid(source_valid),
        .ev      (source_ev),
        .merged  (merged[t])
    );
  end

  // HAND-OVER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map.ack <= 1'b0;
      map.map <= '0;
    end else begin
      map.ack <= map_req_q;
      if (map_req_q) map.map <= merged[map_tag_q];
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
