// Directed test of the port receiver and group reducer against a crossing-level model.
module tb_ports;
  import ulm_pkg::*;

  localparam int WATCHDOG = 200_000;
  localparam int ORBIT = 100;
  localparam int ORBITS = 9;
  localparam int CROSSINGS = ORBIT * ORBITS;
  localparam int PDAT_LATENCY = 5;  // cycles from xing to pdat.valid
  localparam int GRP_LATENCY = 7;  // cycles from xing to grp.valid

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: test did not finish after %0d cycles", WATCHDOG);
  end

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // DESIGN UNDER TEST
  ulm_ctx_if ctx_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_pdat_if pdat ();
  ulm_grp_if grp ();
  ulm_err_if err_prx ();
  ulm_bist_if #(.NUM_RAMS(NUM_PORTS)) bist ();

  logic [NUM_PORTS-1:0][PORT_HIT_W-1:0] port_hits;
  logic [NUM_PORTS-1:0][PORT_TAG_W-1:0] port_tag;
  logic [NUM_PORTS-1:0]                 port_parity;

  ulm_port_rx u_port_rx (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_hits  (port_hits),
      .port_tag   (port_tag),
      .port_parity(port_parity),
      .ctx        (ctx_bus),
      .cfg        (cfg_bus),
      .out        (pdat),
      .err        (err_prx),
      .bist       (bist)
  );

  ulm_group_reduce u_group_reduce (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .in   (pdat),
      .out  (grp)
  );

  // STIMULUS RECORD
  typedef struct {
    logic [PORT_HIT_W-1:0] hits;
    logic [PORT_TAG_W-1:0] tag;
    logic                  parity;
  } port_word_t;

  port_word_t sent[NUM_PORTS][CROSSINGS];
  ulm_ctx_t crossing_ctx[CROSSINGS];
  int delay_at[NUM_PORTS][CROSSINGS];

  // MODEL STATE
  logic [NUM_PORTS-1:0] model_err = '1;
  int changed_at[NUM_PORTS];
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0] model_last_bin = '0;
  logic model_run_last = 1'b0;

  typedef struct {
    logic [NUM_PORTS-1:0][PORT_HIT_W-1:0] hits;
    logic [NUM_PORTS-1:0] port_err;
    logic [NUM_PORTS-1:0] edge_clear;
    ulm_ctx_t ctx;
    int xing_cycle;
  } pdat_t;

  typedef struct {
    logic [NUM_GROUPS-1:0][HITCNT_W-1:0] hits;
    logic [NUM_PORTS-1:0] port_err;
    ulm_ctx_t ctx;
    int xing_cycle;
  } grp_t;

  pdat_t pdat_expect[$];
  grp_t grp_expect[$];
  ulm_event_t event_expect[$];
  int port_errors_seen = 0;
  int rejoins_seen = 0;
  int hits_seen = 0;

  function automatic logic [NUM_BINS-1:0] bins_of(input logic [PORT_HIT_W-1:0] hits, input int ch);
    return hits[ch*NUM_BINS+:NUM_BINS];
  endfunction

  // Model of one crossing, evaluated when it is sent.
  task automatic model_crossing(input int c, input int xing_cycle);
    pdat_t p;
    grp_t g;
    ulm_ctx_t x;
    logic [NUM_PORTS-1:0] parity_bad;
    logic [NUM_PORTS-1:0] tag_bad;
    x = crossing_ctx[c];
    p.ctx = x;
    p.xing_cycle = xing_cycle;
    parity_bad = '0;
    tag_bad = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int d;
      logic refilled;
      logic rejoin;
      logic was_err;
      logic err_now;
      port_word_t w;
      d = delay_at[port][c];
      refilled = (c - changed_at[port]) >= d;
      if (refilled) begin
        w = sent[port][c-d];
        parity_bad[port] = ^{w.hits, w.tag, w.parity};
        tag_bad[port] = w.tag != x.bunch;
      end
      rejoin  = refilled && !parity_bad[port] && !tag_bad[port] && (x.bunch == 0);
      was_err = model_err[port] || (changed_at[port] == c);
      err_now = !refilled || parity_bad[port] || tag_bad[port] || (was_err && !rejoin);
      if (was_err && !err_now) rejoins_seen++;
      if (err_now) port_errors_seen++;
      p.port_err[port] = err_now;
      p.edge_clear[port] = (c == 0) || (x.run && !model_run_last) || (was_err && !err_now);
      p.hits[port] = '0;
      if (!err_now) begin
        for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
          if (cfg_bus.cfg.chan_mask[port][ch])
            p.hits[port][ch*NUM_BINS+:NUM_BINS] = bins_of(w.hits, ch);
        end
      end
      model_err[port] = err_now;
    end
    model_run_last = x.run;
    pdat_expect.push_back(p);

    if (x.run && (parity_bad != '0)) begin
      event_expect.push_back('{code: EV_PORT_PARITY, tag: x.tag, a: 32'(parity_bad),
                             b: 32'(x.bunch)});
    end
    if (x.run && (tag_bad != '0)) begin
      event_expect.push_back('{code: EV_PORT_TAG, tag: x.tag, a: 32'(tag_bad), b: 32'(x.bunch)
                             });
    end

    // leading edges and groups
    g.ctx = x;
    g.port_err = p.port_err;
    g.xing_cycle = xing_cycle;
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [PORT_CHANNELS-1:0] hit;
      for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
        logic [NUM_BINS-1:0] channel_bins;
        logic previous;
        channel_bins = bins_of(p.hits[port], ch);
        previous = model_last_bin[port][ch];
        if (p.edge_clear[port] || (x.restart && (x.bunch == 0))) previous = 1'b0;
        hit[ch] = 1'b0;
        for (int k = 0; k < NUM_BINS; k++) begin
          logic earlier;
          earlier = (k == 0) ? previous : channel_bins[k-1];
          if (channel_bins[k] && !earlier && (k >= cfg_bus.cfg.le_first[port]) && (k <= cfg_bus.cfg.le_last[port]))
            hit[ch] = 1'b1;
        end
        model_last_bin[port][ch] = channel_bins[NUM_BINS-1];
      end
      for (int j = 0; j < GROUPS_PER_PORT; j++) begin
        int count;
        count = 0;
        for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
          if (hit[ch] && cfg_bus.cfg.group_mask[GROUPS_PER_PORT*port+j][ch]) count++;
        end
        g.hits[GROUPS_PER_PORT*port+j] = HITCNT_W'(count);
        hits_seen += count;
      end
    end
    grp_expect.push_back(g);
  endtask

  // OUTPUT CHECKS
  always @(posedge clk) begin
    if (rst_n && pdat.valid) begin
      pdat_t p;
      if (pdat_expect.size() == 0) begin
        fail("unexpected port data");
      end else begin
        p = pdat_expect.pop_front();
        if (cycles - p.xing_cycle != PDAT_LATENCY)
          fail($sformatf("port data after %0d cycles", cycles - p.xing_cycle));
        if (pdat.ctx != p.ctx) fail($sformatf("port data context of bunch %0d", pdat.ctx.bunch));
        if (pdat.port_err !== p.port_err)
          fail($sformatf(
               "bunch %0d port_err %b, expected %b", p.ctx.bunch, pdat.port_err, p.port_err));
        if (pdat.edge_clear !== p.edge_clear)
          fail($sformatf(
               "bunch %0d edge_clear %b, expected %b", p.ctx.bunch, pdat.edge_clear, p.edge_clear));
        if (pdat.hits !== p.hits)
          fail($sformatf("bunch %0d orbit %0d hits differ", p.ctx.bunch, p.ctx.orbit));
      end
    end
    if (rst_n && grp.valid) begin
      grp_t g;
      if (grp_expect.size() == 0) begin
        fail("unexpected group data");
      end else begin
        g = grp_expect.pop_front();
        if (cycles - g.xing_cycle != GRP_LATENCY)
          fail($sformatf("group data after %0d cycles", cycles - g.xing_cycle));
        if (grp.ctx != g.ctx) fail("group context differs");
        if (grp.port_err !== g.port_err) fail("group port_err differs");
        for (int i = 0; i < NUM_GROUPS; i++) begin
          if ((grp.hits[i] !== g.hits[i]) || (grp.zero[i] !== (g.hits[i] == 0))) begin
            fail($sformatf(
                 "bunch %0d group %0d count %0d zero %0d, expected %0d",
                 g.ctx.bunch,
                 i,
                 grp.hits[i],
                 grp.zero[i],
                 g.hits[i]
                 ));
          end
        end
      end
    end
    if (rst_n && err_prx.valid) begin
      ulm_event_t e;
      if (event_expect.size() == 0) begin
        fail($sformatf("unexpected event %s", err_prx.ev.code.name()));
      end else begin
        e = event_expect.pop_front();
        if (err_prx.ev !== e) begin
          fail($sformatf(
               "event %s a %h b %0d, expected %s a %h b %0d",
               err_prx.ev.code.name(),
               err_prx.ev.a,
               err_prx.ev.b,
               e.code.name(),
               e.a,
               e.b
               ));
        end
      end
    end
  end

  // CROSSING DRIVER
  initial begin
    int delay [NUM_PORTS];
    int bunch;
    int phase;

    cfg_bus.cfg = '0;
    cfg_bus.ctrl = '0;
    bist.cmd = '0;
    ctx_bus.xing = 1'b0;
    ctx_bus.phase = '0;
    ctx_bus.ctx = '0;
    ctx_bus.soft_reset = 1'b0;
    port_hits = '0;
    port_tag = '0;
    port_parity = '0;

    delay = '{0, 1, 5, 63, 2, 0, 10, 3};
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_bus.cfg.port_delay[port] = DELAY_W'(delay[port]);
      cfg_bus.cfg.chan_mask[port] = 16'($urandom()) | 16'h0101;
      cfg_bus.cfg.le_first[port] = 3'($urandom_range(0, 3));
      cfg_bus.cfg.le_last[port] = 3'($urandom_range(2, 7));
      changed_at[port] = 0;
    end
    cfg_bus.cfg.chan_mask[0] = '1;
    cfg_bus.cfg.le_first[0]  = 3'd0;
    cfg_bus.cfg.le_last[0]   = 3'd7;
    cfg_bus.cfg.le_first[5]  = 3'd6;
    cfg_bus.cfg.le_last[5]   = 3'd2;
    for (int g = 0; g < NUM_GROUPS; g++) cfg_bus.cfg.group_mask[g] = 16'($urandom());
    cfg_bus.cfg.group_mask[0] = '1;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int c = 0; c < CROSSINGS; c++) begin
      int orbit;
      bunch = c % ORBIT;
      orbit = c / ORBIT;

      // delay change on port 1 two crossings before an orbit start
      if (c == 4 * ORBIT + 98) begin
        delay[1] = 4;
        cfg_bus.cfg.port_delay[1] = DELAY_W'(4);
        changed_at[1] = c;
      end

      crossing_ctx[c] = '0;
      crossing_ctx[c].bunch = BUNCH_W'(bunch);
      crossing_ctx[c].orbit = ORBIT_W'(orbit);
      crossing_ctx[c].tag = NTAG_W'(orbit / 2);
      crossing_ctx[c].restart = (orbit % 2) == 0;
      crossing_ctx[c].run = orbit >= 1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [PORT_HIT_W-1:0] hits;
        logic [PORT_TAG_W-1:0] tag;
        delay_at[port][c] = delay[port];
        for (int i = 0; i < PORT_HIT_W; i++) hits[i] = $urandom_range(0, 99) < 30;
        tag = PORT_TAG_W'((bunch + delay[port]) % ORBIT);
        sent[port][c].hits = hits;
        sent[port][c].tag = tag;
        sent[port][c].parity = ^{hits, tag};
      end

      // faults in the sent words
      if (c == 2 * ORBIT + 20) sent[2][c].parity = ~sent[2][c].parity;
      if (c == 3 * ORBIT + 50) begin
        sent[4][c].tag = sent[4][c].tag ^ 12'h004;
        sent[4][c].parity = ^{sent[4][c].hits, sent[4][c].tag};
        sent[6][c].hits[77] = ~sent[6][c].hits[77];
      end
      if (c == 3 * ORBIT + 53) sent[7][c].tag = sent[7][c].tag ^ 12'h010;
      if (c == 6 * ORBIT + 99) sent[0][c].hits[5] = ~sent[0][c].hits[5];

      // drive the crossing; the phase-11 hold of a relock is exercised on some crossings
      for (phase = 0; phase < NUM_PHASES; phase++) begin
        ctx_bus.phase <= PHASE_W'(phase);
        ctx_bus.xing  <= phase == 0;
        if (phase == 0) begin
          ctx_bus.ctx <= crossing_ctx[c];
          for (int port = 0; port < NUM_PORTS; port++) begin
            port_hits[port] <= sent[port][c].hits;
            port_tag[port] <= sent[port][c].tag;
            port_parity[port] <= sent[port][c].parity;
          end
          model_crossing(c, cycles + 1);
        end else begin
          port_hits <= {NUM_PORTS * PORT_HIT_W{1'bx}};
        end
        @(posedge clk);
      end
      if ((c % 97) == 13) repeat (3) @(posedge clk);
    end
    ctx_bus.xing <= 1'b0;
    repeat (20) @(posedge clk);

    if (pdat_expect.size() != 0)
      fail($sformatf("%0d port data transfers missing", pdat_expect.size()));
    if (grp_expect.size() != 0) fail($sformatf("%0d group transfers missing", grp_expect.size()));
    if (event_expect.size() != 0) fail($sformatf("%0d events missing", event_expect.size()));
    if (rejoins_seen < 10) fail($sformatf("only %0d rejoins", rejoins_seen));
    $display("%0d crossings, %0d port-crossings in error, %0d rejoins, %0d group hits", CROSSINGS,
             port_errors_seen, rejoins_seen, hits_seen);
    if (errors == 0) $display("RESULT: PASS tb_ports");
    else $display("RESULT: FAIL tb_ports (%0d errors)", errors);
    $finish;
  end

endmodule
