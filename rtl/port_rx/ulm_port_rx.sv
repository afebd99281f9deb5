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

  // CROSSING SCHEDULE
  logic [NUM_STAGES:1] stage;  // bit k is high k cycles after xing

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[NUM_STAGES-1:1], ctx.xing};
    end
  end

  // INPUT CAPTURE
  line_word_t [NUM_PORTS-1:0] line_in;
  ulm_ctx_t ctx_q;
  logic [NUM_PORTS-1:0][DELAY_W-1:0] delay_q;
  logic [NUM_PORTS-1:0] delay_changed;
  logic [NUM_PORTS-1:0][DELAY_W-1:0] fill_count;  // crossings written since reset or a delay change

  always_ff @(posedge clk) begin
    if (ctx.xing) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        line_in[p] <= '{hits: port_hits[p], tag: port_tag[p], parity: port_parity[p]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q         <= '0;
      delay_q       <= '0;
      delay_changed <= '0;
      fill_count    <= '0;
    end else begin
      if (ctx.xing) begin
        ctx_q <= ctx.ctx;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ctx.xing) begin
          delay_q[p]       <= cfg.cfg.port_delay[p];
          delay_changed[p] <= cfg.cfg.port_delay[p] != delay_q[p];
          if (cfg.cfg.port_delay[p] != delay_q[p]) begin
            fill_count[p] <= '0;
          end
        end else if (stage[STAGE_STATE] && (fill_count[p] != '1)) begin
          fill_count[p] <= fill_count[p] + 1'b1;
        end
      end
    end
  end

  // DELAY LINES
  logic [DELAY_W-1:0] write_ptr;
  logic [NUM_PORTS-1:0][LINE_W-1:0] line_out;
  logic [NUM_PORTS-1:0] line_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (stage[STAGE_READ]) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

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
  logic [NUM_PORTS-1:0] refilled_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      delayed[p]  = (delay_q[p] == '0) ? line_in[p] : line_word_t'(line_out[p]);
      refilled[p] = fill_count[p] >= delay_q[p];
    end
  end

  // Unwritten RAM words are not checked, because the port stays in error until refilled.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_bad_q <= '0;
      tag_bad_q    <= '0;
      refilled_q   <= '0;
    end else if (stage[STAGE_CHECK]) begin
      refilled_q <= refilled;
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
  logic [NUM_PORTS-1:0] in_error;
  logic [NUM_PORTS-1:0] rejoin;
  logic [NUM_PORTS-1:0] error_now;
  logic                 primed;  // a crossing has been processed since reset
  logic                 run_last;
  logic [NUM_PORTS-1:0] late_fail;  // the reducer's check failed for the crossing in ctx_q

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rejoin[p] = refilled_q[p] && !parity_bad_q[p] && !tag_bad_q[p] && (ctx_q.bunch == '0);
      error_now[p] = !refilled_q[p] || parity_bad_q[p] || tag_bad_q[p] ||
          ((in_error[p] || delay_changed[p]) && !rejoin[p]);
    end
  end

  // A port whose crossing failed in the reducer stays in error as after a parity error.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_error  <= '1;
      primed    <= 1'b0;
      run_last  <= 1'b0;
      late_fail <= '0;
    end else begin
      late_fail <= out.recheck_fail;
      if (stage[STAGE_STATE]) begin
        in_error <= error_now;
        primed   <= 1'b1;
        run_last <= ctx_q.run;
      end else if (late_fail != '0) begin
        in_error <= in_error | late_fail;
      end
    end
  end

  // PORT DATA OUTPUT
  logic [NUM_PORTS-1:0] edge_clear;
  logic [NUM_PORTS-1:0] out_parity;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      edge_clear[p] = !primed || (ctx_q.run && !run_last) ||
          ((in_error[p] || delay_changed[p]) && !error_now[p]);
      out_parity[p] = (!error_now[p] && hits_parity_q[p]) ^ error_now[p] ^ edge_clear[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid      <= 1'b0;
      out.ctx        <= '0;
      out.port_err   <= '0;
      out.edge_clear <= '0;
    end else begin
      out.valid <= stage[STAGE_STATE];
      if (stage[STAGE_STATE]) begin
        out.ctx        <= ctx_q;
        out.port_err   <= error_now;
        out.edge_clear <= edge_clear;
      end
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
  logic       tag_event_pending;
  ulm_event_t tag_event_q;
  ulm_event_t parity_event;
  ulm_event_t tag_event;
  ulm_event_t late_event;

  always_comb begin
    parity_event      = '0;
    parity_event.code = EV_PORT_PARITY;
    parity_event.tag  = ctx_q.tag;
    parity_event.a    = 32'(parity_bad_q);
    parity_event.b    = 32'(ctx_q.bunch);
    tag_event         = parity_event;
    tag_event.code    = EV_PORT_TAG;
    tag_event.a       = 32'(tag_bad_q);
    late_event        = parity_event;
    late_event.a      = 32'(late_fail);
  end

  // A crossing with both kinds sends the tag event one cycle after the parity event. A failure
  // found by the reducer comes back at least two cycles later and is sent as a parity event of
  // its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid         <= 1'b0;
      err.ev            <= '0;
      tag_event_pending <= 1'b0;
      tag_event_q       <= '0;
    end else begin
      err.valid         <= 1'b0;
      tag_event_pending <= 1'b0;
      if (stage[STAGE_STATE] && ctx_q.run && (parity_bad_q != '0)) begin
        err.valid         <= 1'b1;
        err.ev            <= parity_event;
        tag_event_pending <= tag_bad_q != '0;
        tag_event_q       <= tag_event;
      end else if (stage[STAGE_STATE] && ctx_q.run && (tag_bad_q != '0)) begin
        err.valid <= 1'b1;
        err.ev    <= tag_event;
      end else if (tag_event_pending) begin
        err.valid <= 1'b1;
        err.ev    <= tag_event_q;
      end else if (ctx_q.run && (late_fail != '0)) begin
        err.valid <= 1'b1;
        err.ev    <= late_event;
      end
    end
  end

endmodule
