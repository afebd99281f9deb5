// Port delay lines, parity and tag checks, channel masks and per-port error state.
module ulm_port_rx (
    input logic clk,
    input logic rst_n,
    input logic [ulm_pkg::NUM_PORTS-1:0][ulm_pkg::PORT_HIT_W-1:0] port_hits,
    input logic [ulm_pkg::NUM_PORTS-1:0][ulm_pkg::PORT_TAG_W-1:0] port_tag,
    input logic [ulm_pkg::NUM_PORTS-1:0] port_parity,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_pdat_if.src out,
    ulm_err_if.src err,
    ulm_bist_if.ram bist
);
  import ulm_pkg::*;

  localparam int LINE_W = PORT_HIT_W + PORT_TAG_W + 1;
  localparam int NUM_STAGES = 4;
  localparam int STAGE_WRITE = 1;
  localparam int STAGE_READ = 2;
  localparam int STAGE_CHECK = 3;
  localparam int STAGE_STATE = 4;

  typedef struct packed {
    logic [PORT_HIT_W-1:0] hits;
    logic [PORT_TAG_W-1:0] tag;
    logic                  parity;
  } line_word_t;

  typedef struct packed {
    logic [DELAY_W-1:0] write_ptr;
    logic [NUM_PORTS-1:0][DELAY_W-1:0] delay;
    logic [NUM_PORTS-1:0] delay_changed;
    logic [NUM_PORTS-1:0][DELAY_W-1:0] fill_count;  // crossings since reset or a delay change
    logic [NUM_PORTS-1:0] refilled;
    logic [NUM_PORTS-1:0] in_error;
    logic primed;  // a crossing has been processed since reset
    logic run_last;
  } port_state_t;

  typedef struct packed {
    logic     valid;
    ulm_ctx_t ctx;
  } carry_t;

  localparam port_state_t PORT_STATE_RESET = '{
      write_ptr: '0,
      delay: '0,
      delay_changed: '0,
      fill_count: '0,
      refilled: '0,
      in_error: '1,
      primed: 1'b0,
      run_last: 1'b0
  };

  // CROSSING SCHEDULE
  // The schedule, the context and the port state with the line pointer and delays are held in
  // three copies that take the voted value in every cycle, so that one flipped bit can move no
  // crossing's counts.
  logic [NUM_STAGES:1] stage;  // bit k is high k cycles after xing
  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                stage_mismatch;
  logic                ctx_mismatch;
  logic                state_mismatch;
  logic                out_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_tmr_reg #(
      .WIDTH(NUM_STAGES)
  ) u_stage (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({stage[NUM_STAGES-1:1], ctx.xing}),
      .q       (stage),
      .mismatch(stage_mismatch)
  );

  // INPUT CAPTURE
  line_word_t [NUM_PORTS-1:0] line_in;
  ulm_ctx_t ctx_q;
  logic [NUM_PORTS-1:0][DELAY_W-1:0] delay_q;
  port_state_t state;
  port_state_t state_next;

  ulm_tmr_reg #(
      .WIDTH($bits(ulm_ctx_t))
  ) u_ctx (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (ctx.xing),
      .wdata   (ctx.ctx),
      .q       (ctx_q),
      .mismatch(ctx_mismatch)
  );

  always_ff @(posedge clk) begin
    if (ctx.xing) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        line_in[p] <= '{hits: port_hits[p], tag: port_tag[p], parity: port_parity[p]};
      end
    end
  end

  assign delay_q = state.delay;

  // DELAY LINES
  logic [DELAY_W-1:0] write_ptr;
  logic [NUM_PORTS-1:0][LINE_W-1:0] line_out;
  logic [NUM_PORTS-1:0] line_fail;

  assign write_ptr = state.write_ptr;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_line
    logic               ram_ce;
    logic [DELAY_W-1:0] ram_addr;

    assign ram_ce   = stage[STAGE_WRITE] || (stage[STAGE_READ] && (delay_q[p] != '0));
    assign ram_addr = stage[STAGE_WRITE] ? write_ptr : write_ptr - delay_q[p];

    ulm_sram_sp #(
        .WORDS(DELAY_DEPTH),
        .BITS (LINE_W)
    ) u_line (
        .clk      (clk),
        .rst_n    (rst_n),
        .ce       (ram_ce),
        .we       (stage[STAGE_WRITE]),
        .addr     (ram_addr),
        .wdata    (line_in[p]),
        .rdata    (line_out[p]),
        .bist     (bist.cmd),
        .bist_fail(line_fail[p])
    );
  end

  assign bist.fail = line_fail;

  // PARITY AND TAG CHECK
  line_word_t [NUM_PORTS-1:0] delayed;
  logic [NUM_PORTS-1:0][PORT_HIT_W-1:0] hits_q;
  logic [NUM_PORTS-1:0][PORT_HIT_W-1:0] hits_masked;
  logic [NUM_PORTS-1:0] hits_parity_q;
  logic [NUM_PORTS-1:0] parity_bad_q;
  logic [NUM_PORTS-1:0] tag_bad_q;
  logic [NUM_PORTS-1:0] refilled;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      delayed[p]  = (delay_q[p] == '0) ? line_in[p] : line_word_t'(line_out[p]);
      refilled[p] = state.fill_count[p] >= delay_q[p];
    end
  end

  // Unwritten RAM words are not checked, because the port stays in error until refilled.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_bad_q <= '0;
      tag_bad_q    <= '0;
    end else if (stage[STAGE_CHECK]) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        parity_bad_q[p] <= refilled[p] && (^delayed[p]);
        tag_bad_q[p]    <= refilled[p] && (delayed[p].tag != ctx_q.bunch);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
        hits_masked[p][ch*NUM_BINS+:NUM_BINS] =
            cfg.cfg.chan_mask[p][ch] ? delayed[p].hits[ch*NUM_BINS+:NUM_BINS] : '0;
      end
    end
  end

  // The masked word takes a new parity bit here, in the cycle of the line check, so that the
  // reducer can check every register between the two.
  always_ff @(posedge clk) begin
    if (stage[STAGE_CHECK]) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        hits_q[p]        <= hits_masked[p];
        hits_parity_q[p] <= ^hits_masked[p];
      end
    end
  end

  // ERROR STATE
  logic [NUM_PORTS-1:0] rejoin;
  logic [NUM_PORTS-1:0] error_now;
  logic [NUM_PORTS-1:0] late_fail;  // the reducer's check failed for the crossing in ctx_q

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rejoin[p] = state.refilled[p] && !parity_bad_q[p] && !tag_bad_q[p] && (ctx_q.bunch == '0);
      error_now[p] = !state.refilled[p] || parity_bad_q[p] || tag_bad_q[p] ||
          ((state.in_error[p] || state.delay_changed[p]) && !rejoin[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_fail <= '0;
    end else begin
      late_fail <= out.recheck_fail;
    end
  end

  // A port whose crossing failed in the reducer stays in error as after a parity error. The
  // crossing start, the check and the state update never fall in the same cycle.
  always_comb begin
    state_next = state;
    if (ctx.xing) begin
      state_next.delay = cfg.cfg.port_delay;
    end
    if (stage[STAGE_READ]) begin
      state_next.write_ptr = state.write_ptr + 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ctx.xing) begin
        state_next.delay_changed[p] = cfg.cfg.port_delay[p] != delay_q[p];
        if (cfg.cfg.port_delay[p] != delay_q[p]) state_next.fill_count[p] = '0;
      end else if (stage[STAGE_STATE] && (state.fill_count[p] != '1)) begin
        state_next.fill_count[p] = state.fill_count[p] + 1'b1;
      end
    end
    if (stage[STAGE_CHECK]) begin
      state_next.refilled = refilled;
    end
    if (stage[STAGE_STATE]) begin
      state_next.in_error = error_now;
      state_next.primed   = 1'b1;
      state_next.run_last = ctx_q.run;
    end else begin
      state_next.in_error = state.in_error | late_fail;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(port_state_t)),
      .RESET(PORT_STATE_RESET)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (state_next),
      .q       (state),
      .mismatch(state_mismatch)
  );

  // PORT DATA OUTPUT
  logic   [NUM_PORTS-1:0] edge_clear;
  logic   [NUM_PORTS-1:0] out_parity;
  carry_t                 carry;
  carry_t                 carry_next;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      edge_clear[p] = !state.primed || (ctx_q.run && !state.run_last) ||
          ((state.in_error[p] || state.delay_changed[p]) && !error_now[p]);
      out_parity[p] = (!error_now[p] && hits_parity_q[p]) ^ error_now[p] ^ edge_clear[p];
    end
  end

  always_comb begin
    carry_next.valid = stage[STAGE_STATE];
    carry_next.ctx   = stage[STAGE_STATE] ? ctx_q : carry.ctx;
  end

  ulm_tmr_reg #(
      .WIDTH($bits(carry_t))
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (carry_next),
      .q       (carry),
      .mismatch(out_mismatch)
  );

  assign out.valid = carry.valid;
  assign out.ctx   = carry.ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.port_err   <= '0;
      out.edge_clear <= '0;
    end else if (stage[STAGE_STATE]) begin
      out.port_err   <= error_now;
      out.edge_clear <= edge_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (stage[STAGE_STATE]) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        out.hits[p]   <= error_now[p] ? '0 : hits_q[p];
        out.parity[p] <= out_parity[p];
      end
    end
  end

  // ERROR EVENTS
  // The event output and the queued tag event are held in three copies as well. Every event of the
  // port receiver names its ports in a and its bunch in b, so only those bits are kept.
  typedef struct packed {
    logic                 valid;
    ulm_ev_e              code;
    logic [NTAG_W-1:0]    tag;
    logic [NUM_PORTS-1:0] ports;
    logic [BUNCH_W-1:0]   bunch;
    logic                 tag_pending;
    logic [NUM_PORTS-1:0] tag_ports;
  } report_t;

  report_t report;
  report_t report_next;
  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    report_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // A crossing with both kinds sends the tag event one cycle after the parity event, with the
  // crossing's tag and bunch still in place. A failure found by the reducer comes back at least
  // two cycles later and is sent as a parity event of its own.
  always_comb begin
    report_next             = report;
    report_next.valid       = 1'b0;
    report_next.tag_pending = 1'b0;
    if (stage[STAGE_STATE] && ctx_q.run && (parity_bad_q != '0)) begin
      report_next.valid       = 1'b1;
      report_next.code        = EV_PORT_PARITY;
      report_next.tag         = ctx_q.tag;
      report_next.ports       = parity_bad_q;
      report_next.bunch       = ctx_q.bunch;
      report_next.tag_pending = tag_bad_q != '0;
      report_next.tag_ports   = tag_bad_q;
    end else if (stage[STAGE_STATE] && ctx_q.run && (tag_bad_q != '0)) begin
      report_next.valid = 1'b1;
      report_next.code  = EV_PORT_TAG;
      report_next.tag   = ctx_q.tag;
      report_next.ports = tag_bad_q;
      report_next.bunch = ctx_q.bunch;
    end else if (report.tag_pending) begin
      report_next.valid = 1'b1;
      report_next.code  = EV_PORT_TAG;
      report_next.ports = report.tag_ports;
    end else if (ctx_q.run && (late_fail != '0)) begin
      report_next.valid = 1'b1;
      report_next.code  = EV_PORT_PARITY;
      report_next.tag   = ctx_q.tag;
      report_next.ports = late_fail;
      report_next.bunch = ctx_q.bunch;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(report_t))
  ) u_report (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (report_next),
      .q       (report),
      .mismatch(report_mismatch)
  );

  always_comb begin
    err.valid   = report.valid;
    err.ev      = '0;
    err.ev.code = report.code;
    err.ev.tag  = report.tag;
    err.ev.a    = 32'(report.ports);
    err.ev.b    = 32'(report.bunch);
  end

endmodule
