// Directed test of the port receiver and group reducer against a crossing-level model.
module tb_ports;
  import ulm_pkg::*;

  localparam int WATCHDOG = 200_000;
  localparam int ORBIT = 100;
  localparam int ORBITS = 9;
  localparam int CROSSINGS = ORBIT * ORBITS;
  localparam int PDAT_LATENCY = 5;  // cycles from xing to pdat.valid
  localparam int GRP_LATENCY = 7;  // cycles from xing to grp.valid and bkg.valid
  localparam int AUX_LATENCY = 8;  // cycles from xing to aux.valid
  localparam int CONFIG_CROSSINGS = 25;  // crossings between changes of the auxiliary settings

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
  ulm_aux_if aux_bus ();
  ulm_bkg_if bkg_bus ();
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
      .out  (grp),
      .aux  (aux_bus),
      .bkg  (bkg_bus)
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
    logic [NUM_GROUPS-1:0][HITCNT_W-1:0] oot;
    logic [NUM_PORTS-1:0] port_err;
    ulm_ctx_t ctx;
    int xing_cycle;
  } grp_t;

  typedef struct {
    int le_count[NUM_BINS];
    logic [NUM_COINC-1:0] coinc;
    int oot_count;
    logic [AUX_CHECK_NUM-1:0] spoiled;  // check bits expected inverted
    int port_le_count[NUM_PORTS][NUM_BINS];
    int port_oot_count[NUM_PORTS];
    logic [NUM_COINC-1:0][4:0] pair_a;
    logic [NUM_COINC-1:0][4:0] pair_b;
    ulm_ctx_t ctx;
    int xing_cycle;
  } aux_t;

  pdat_t pdat_expect[$];
  grp_t grp_expect[$];
  aux_t aux_expect[$];
  ulm_event_t event_expect[$];
  int port_errors_seen = 0;
  int rejoins_seen = 0;
  int hits_seen = 0;

  // auxiliary stimulus coverage
  int bins_seen[NUM_BINS] = '{default: 0};
  int oot_seen = 0;
  int oot_empty_seen = 0;
  int coinc_set_seen[NUM_COINC] = '{default: 0};
  int coinc_clear_seen[NUM_COINC] = '{default: 0};
  int pair_kind_seen[3] = '{default: 0};  // one group twice, two groups of a port, two ports
  int scanned_err_seen = 0;

  // out-of-time group count coverage
  int group_oot_seen = 0;
  int group_oot_shared_seen = 0;  // a channel counted in two groups of its port
  int group_oot_err_seen = 0;     // a port in error with out-of-time edges in its data

  function automatic logic [NUM_BINS-1:0] bins_of(input logic [PORT_HIT_W-1:0] hits, input int ch);
    return hits[ch*NUM_BINS+:NUM_BINS];
  endfunction

  // Model of one crossing, evaluated when it is sent.
  task automatic model_crossing(input int c, input int xing_cycle);
    pdat_t p;
    grp_t g;
    aux_t a;
    ulm_ctx_t x;
    logic [NUM_PORTS-1:0] parity_bad;
    logic [NUM_PORTS-1:0] tag_bad;
    logic [NUM_PORTS-1:0] sent_oot;  // the word sent has an edge at bin 1..7 in the window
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
      sent_oot[port] = 1'b0;
      if (refilled) begin
        w = sent[port][c-d];
        parity_bad[port] = ^{w.hits, w.tag, w.parity};
        tag_bad[port] = w.tag != x.bunch;
        for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
          for (int k = 1; k < NUM_BINS; k++) begin
            if (w.hits[ch*NUM_BINS+k] && !w.hits[ch*NUM_BINS+k-1] &&
                (k >= cfg_bus.cfg.oot_first[port]) && (k <= cfg_bus.cfg.oot_last[port]))
              sent_oot[port] = 1'b1;
          end
        end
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
    a.ctx = x;
    a.xing_cycle = xing_cycle;
    a.le_count = '{default: 0};
    a.oot_count = 0;
    a.spoiled = '0;
    a.port_le_count = '{default: 0};
    a.port_oot_count = '{default: 0};
    a.pair_a = cfg_bus.cfg.coinc_a;
    a.pair_b = cfg_bus.cfg.coinc_b;
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [PORT_CHANNELS-1:0] hit;
      logic [PORT_CHANNELS-1:0] oot;
      if (p.port_err[port] && cfg_bus.cfg.le_scan_ports[port]) scanned_err_seen++;
      for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
        logic [NUM_BINS-1:0] channel_bins;
        logic previous;
        int first;
        logic out_of_time;
        channel_bins = bins_of(p.hits[port], ch);
        oot[ch] = 1'b0;
        previous = model_last_bin[port][ch];
        if (p.edge_clear[port] || (x.restart && (x.bunch == 0))) previous = 1'b0;
        hit[ch] = 1'b0;
        first = -1;
        out_of_time = 1'b0;
        for (int k = 0; k < NUM_BINS; k++) begin
          logic earlier;
          logic leading;
          earlier = (k == 0) ? previous : channel_bins[k-1];
          leading = channel_bins[k] && !earlier;
          if (leading && (k >= cfg_bus.cfg.le_first[port]) && (k <= cfg_bus.cfg.le_last[port]))
            hit[ch] = 1'b1;
          if (leading && (k >= cfg_bus.cfg.oot_first[port]) && (k <= cfg_bus.cfg.oot_last[port]))
            out_of_time = 1'b1;
          if (leading && (first < 0)) first = k;
        end
        if ((first >= 0) && cfg_bus.cfg.le_scan_ports[port]) begin
          a.le_count[first]++;
          a.port_le_count[port][first]++;
        end
        if (out_of_time) begin
          a.oot_count++;
          a.port_oot_count[port]++;
          oot[ch] = 1'b1;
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
      // A port in error counts no out-of-time edge, whatever its data holds.
      if (p.port_err[port] && sent_oot[port]) group_oot_err_seen++;
      for (int j = 0; j < GROUPS_PER_PORT; j++) begin
        logic [PORT_CHANNELS-1:0] counted;
        counted = p.port_err[port] ? '0 : (oot & cfg_bus.cfg.group_mask[GROUPS_PER_PORT*port+j]);
        g.oot[GROUPS_PER_PORT*port+j] = HITCNT_W'($countones(counted));
        if (counted != '0) group_oot_seen++;
        if ((j > 0) && ((counted & oot & cfg_bus.cfg.group_mask[GROUPS_PER_PORT*port+j-1]) != '0))
          group_oot_shared_seen++;
      end
    end
    grp_expect.push_back(g);

    for (int j = 0; j < NUM_COINC; j++) begin
      a.coinc[j] = (g.hits[cfg_bus.cfg.coinc_a[j]] != 0) && (g.hits[cfg_bus.cfg.coinc_b[j]] != 0);
      if (a.coinc[j]) coinc_set_seen[j]++;
      else coinc_clear_seen[j]++;
    end
    for (int k = 0; k < NUM_BINS; k++) if (a.le_count[k] != 0) bins_seen[k]++;
    if (a.oot_count != 0) oot_seen++;
    else oot_empty_seen++;
    aux_expect.push_back(a);
  endtask

  // Settings of the auxiliary values, changed between crossings. Pair j takes a different kind of
  // pair in each setting, so every pair meets every kind.
  task automatic randomize_aux_settings(input int setting);
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_bus.cfg.oot_first[port] = 3'($urandom());
      cfg_bus.cfg.oot_last[port]  = 3'($urandom());
    end
    case (setting % 4)
      0: cfg_bus.cfg.le_scan_ports = '1;
      1: cfg_bus.cfg.le_scan_ports = '0;
      default: cfg_bus.cfg.le_scan_ports = NUM_PORTS'($urandom());
    endcase
    for (int j = 0; j < NUM_COINC; j++) begin
      int a;
      int b;
      int kind;
      kind = (j + setting) % 4;
      if (kind == 3) kind = $urandom_range(0, 2);
      a = $urandom_range(0, NUM_GROUPS - 1);
      case (kind)
        0: b = a;
        1: b = (a & ~(GROUPS_PER_PORT - 1)) | ((a + $urandom_range(1, 3)) % GROUPS_PER_PORT);
        default: b = (a + GROUPS_PER_PORT * $urandom_range(1, NUM_PORTS - 1)) % NUM_GROUPS;
      endcase
      cfg_bus.cfg.coinc_a[j] = 5'(a);
      cfg_bus.cfg.coinc_b[j] = 5'(b);
      pair_kind_seen[kind]++;
    end
  endtask

  // REDUCER STRIKES
  // One bit of an edge-stage or partial-count register of the reducer is flipped in the cycle in
  // which it is read. An edge-stage strike must fail the port in the reducer. A partial-count strike
  // on a port that enters the sum must reach the auxiliary output with its check bit inverted, and
  // one on a port left out of the sum, by LE_SCAN_PORTS or by a port error, must change nothing.
  typedef enum {
    SITE_EDGE,
    SITE_FIRST_EDGE,
    SITE_OOT,
    SITE_PARTIAL_BIN,
    SITE_PARTIAL_OOT,
    SITE_PARTIAL_COINC
  } site_t;

  typedef struct {
    int crossing;
    site_t site;
    int port;
    int index;  // channel, bin or pair
  } strike_t;

  int strikes_done = 0;

  // partial-count strikes by site and port state: summed, not scanned, in error
  int partial_bin_struck[3] = '{default: 0};
  int partial_oot_struck[3] = '{default: 0};

  function automatic bit is_crossing(input ulm_ctx_t x, input int c);
    return (x.bunch == BUNCH_W'(c % ORBIT)) && (x.orbit == ORBIT_W'(c / ORBIT));
  endfunction

  function automatic bit expected_entry_is(input int c);
    return (grp_expect.size() > 0) && (aux_expect.size() > 0) &&
        is_crossing(grp_expect[$].ctx, c) && is_crossing(aux_expect[$].ctx, c);
  endfunction

  // the port counts nothing in this crossing and stays in error until it rejoins
  task automatic model_reducer_fail(input int c, input int port);
    ulm_ctx_t x;
    x = crossing_ctx[c];
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      grp_expect[$].hits[GROUPS_PER_PORT*port+j] = '0;
      grp_expect[$].oot[GROUPS_PER_PORT*port+j]  = '0;
    end
    grp_expect[$].port_err[port] = 1'b1;
    for (int k = 0; k < NUM_BINS; k++) begin
      aux_expect[$].le_count[k] -= aux_expect[$].port_le_count[port][k];
      aux_expect[$].port_le_count[port][k] = 0;
    end
    aux_expect[$].oot_count -= aux_expect[$].port_oot_count[port];
    aux_expect[$].port_oot_count[port] = 0;
    for (int j = 0; j < NUM_COINC; j++) begin
      aux_expect[$].coinc[j] = (grp_expect[$].hits[aux_expect[$].pair_a[j]] != 0) &&
          (grp_expect[$].hits[aux_expect[$].pair_b[j]] != 0);
    end
    model_err[port] = 1'b1;
    model_last_bin[port] = '0;
    if (x.run) begin
      event_expect.push_back('{code: EV_PORT_PARITY, tag: x.tag, a: 32'(1 << port),
                             b: 32'(x.bunch)});
    end
  endtask

  task automatic strike(input strike_t hit);
    string port_state;
    if (hit.site inside {SITE_EDGE, SITE_FIRST_EDGE, SITE_OOT}) begin
      // A function call in the event control is refused once coverage makes it impure.
      do @(negedge clk);
      while (!((u_group_reduce.edge_valid === 1'b1) &&
               is_crossing(u_group_reduce.edge_ctx, hit.crossing)));
      if (!expected_entry_is(hit.crossing)) fail("strike planned on a crossing not modelled");
      port_state = grp_expect[$].port_err[hit.port] ? "in error" : "counted";
      if (!cfg_bus.cfg.le_scan_ports[hit.port]) port_state = {port_state, ", not scanned"};
      case (hit.site)
        SITE_EDGE:
        u_group_reduce.edge_channel_edge[hit.port][hit.index] =
            ~u_group_reduce.edge_channel_edge[hit.port][hit.index];
        SITE_FIRST_EDGE:
        u_group_reduce.edge_first_edge[hit.port][hit.index][1] =
            ~u_group_reduce.edge_first_edge[hit.port][hit.index][1];
        default:
        u_group_reduce.edge_oot[hit.port][hit.index] =
            ~u_group_reduce.edge_oot[hit.port][hit.index];
      endcase
      model_reducer_fail(hit.crossing, hit.port);
    end else begin
      do @(negedge clk); while (!((grp.valid === 1'b1) && is_crossing(grp.ctx, hit.crossing)));
      if (!expected_entry_is(hit.crossing)) fail("strike planned on a crossing not modelled");
      port_state = grp_expect[$].port_err[hit.port] ? "in error" : "counted";
      if (!cfg_bus.cfg.le_scan_ports[hit.port]) port_state = {port_state, ", not scanned"};
      $assertoff(0, u_group_reduce.u_checker);
      case (hit.site)
        SITE_PARTIAL_BIN: begin
          if (grp_expect[$].port_err[hit.port]) begin
            partial_bin_struck[2]++;
          end else if (!cfg_bus.cfg.le_scan_ports[hit.port]) begin
            partial_bin_struck[1]++;
          end else begin
            partial_bin_struck[0]++;
            aux_expect[$].le_count[hit.index] +=
                u_group_reduce.partial_bin[hit.index][hit.port][0] ? -1 : 1;
            aux_expect[$].spoiled[hit.index] = 1'b1;
          end
          u_group_reduce.partial_bin[hit.index][hit.port][0] =
              ~u_group_reduce.partial_bin[hit.index][hit.port][0];
        end
        SITE_PARTIAL_OOT: begin
          if (grp_expect[$].port_err[hit.port]) begin
            partial_oot_struck[2]++;
          end else begin
            partial_oot_struck[0]++;
            aux_expect[$].oot_count += u_group_reduce.partial_oot[hit.port][0] ? -1 : 1;
            aux_expect[$].spoiled[NUM_BINS+1] = 1'b1;
          end
          u_group_reduce.partial_oot[hit.port][0] = ~u_group_reduce.partial_oot[hit.port][0];
        end
        default: begin
          aux_expect[$].coinc[hit.index] = ~aux_expect[$].coinc[hit.index];
          aux_expect[$].spoiled[NUM_BINS] = 1'b1;
          u_group_reduce.partial_coinc[hit.index] = ~u_group_reduce.partial_coinc[hit.index];
        end
      endcase
      @(negedge clk iff (aux_bus.valid === 1'b1));
      @(negedge clk);
      $asserton(0, u_group_reduce.u_checker);
    end
    strikes_done++;
    $display("strike %s on port %0d index %0d in bunch %0d orbit %0d, port %s", hit.site.name(),
             hit.port, hit.index, hit.crossing % ORBIT, hit.crossing / ORBIT, port_state);
  endtask

  strike_t strikes[] = '{
      '{crossing: 60, site: SITE_OOT, port: 0, index: 3},
      '{crossing: 130, site: SITE_OOT, port: 3, index: 5},
      '{crossing: 140, site: SITE_PARTIAL_BIN, port: 4, index: 2},
      '{crossing: 210, site: SITE_FIRST_EDGE, port: 0, index: 2},
      '{crossing: 310, site: SITE_EDGE, port: 6, index: 9},
      '{crossing: 410, site: SITE_PARTIAL_BIN, port: 0, index: 1},
      '{crossing: 418, site: SITE_PARTIAL_BIN, port: 5, index: 0},
      '{crossing: 430, site: SITE_PARTIAL_OOT, port: 5, index: 0},
      '{crossing: 450, site: SITE_PARTIAL_BIN, port: 0, index: 1},
      '{crossing: 560, site: SITE_PARTIAL_OOT, port: 2, index: 0},
      '{crossing: 610, site: SITE_FIRST_EDGE, port: 4, index: 11},
      '{crossing: 720, site: SITE_PARTIAL_COINC, port: 0, index: 2},
      '{crossing: 810, site: SITE_PARTIAL_BIN, port: 7, index: 0}
  };

  initial begin
    foreach (strikes[i]) strike(strikes[i]);
  end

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
        if (bkg_bus.valid !== 1'b1) fail("no out-of-time counts with the group counts");
        if (bkg_bus.ctx != g.ctx) fail("out-of-time count context differs");
        for (int i = 0; i < NUM_GROUPS; i++) begin
          if ((bkg_bus.oot[i] !== g.oot[i]) || (bkg_bus.check[i] !== ^g.oot[i]))
            fail($sformatf(
                 "bunch %0d group %0d out-of-time count %0d check %b, expected %0d",
                 g.ctx.bunch,
                 i,
                 bkg_bus.oot[i],
                 bkg_bus.check[i],
                 g.oot[i]
                 ));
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
    if (rst_n && bkg_bus.valid && !grp.valid) fail("out-of-time counts without group counts");
    if (rst_n && aux_bus.valid) begin
      aux_t a;
      logic [AUX_CHECK_NUM-1:0] parity;
      for (int k = 0; k < NUM_BINS; k++) parity[k] = ^aux_bus.le_count[k];
      parity[NUM_BINS]   = ^aux_bus.coinc;
      parity[NUM_BINS+1] = ^aux_bus.oot_count;
      if (aux_expect.size() == 0) begin
        fail("unexpected auxiliary values");
      end else begin
        a = aux_expect.pop_front();
        if (aux_bus.check !== (parity ^ a.spoiled))
          fail($sformatf(
               "bunch %0d orbit %0d check bits %b, values give %b, inverted %b",
               a.ctx.bunch,
               a.ctx.orbit,
               aux_bus.check,
               parity,
               a.spoiled
               ));
        if (cycles - a.xing_cycle != AUX_LATENCY)
          fail($sformatf("auxiliary values after %0d cycles", cycles - a.xing_cycle));
        if (aux_bus.ctx != a.ctx) fail("auxiliary context differs");
        for (int k = 0; k < NUM_BINS; k++) begin
          if (aux_bus.le_count[k] !== LECNT_W'(a.le_count[k]))
            fail($sformatf(
                 "bunch %0d orbit %0d le_count[%0d] %0d, expected %0d",
                 a.ctx.bunch,
                 a.ctx.orbit,
                 k,
                 aux_bus.le_count[k],
                 a.le_count[k]
                 ));
        end
        if (aux_bus.coinc !== a.coinc)
          fail($sformatf(
               "bunch %0d orbit %0d coinc %b, expected %b",
               a.ctx.bunch,
               a.ctx.orbit,
               aux_bus.coinc,
               a.coinc
               ));
        if (aux_bus.oot_count !== LECNT_W'(a.oot_count))
          fail($sformatf(
               "bunch %0d orbit %0d oot_count %0d, expected %0d",
               a.ctx.bunch,
               a.ctx.orbit,
               aux_bus.oot_count,
               a.oot_count
               ));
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
    int delay[NUM_PORTS];
    int bunch;
    int phase;
    int density;  // percent of bins set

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

      if ((c % CONFIG_CROSSINGS) == 0) randomize_aux_settings(c / CONFIG_CROSSINGS);

      crossing_ctx[c] = '0;
      crossing_ctx[c].bunch = BUNCH_W'(bunch);
      crossing_ctx[c].orbit = ORBIT_W'(orbit);
      crossing_ctx[c].tag = NTAG_W'(orbit / 2);
      crossing_ctx[c].restart = (orbit % 2) == 0;
      crossing_ctx[c].run = orbit >= 1;
      density = $urandom_range(2, 50);
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [PORT_HIT_W-1:0] hits;
        logic [PORT_TAG_W-1:0] tag;
        delay_at[port][c] = delay[port];
        for (int i = 0; i < PORT_HIT_W; i++) hits[i] = $urandom_range(0, 99) < density;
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
      if (c == 4 * ORBIT + 15) sent[5][c].parity = ~sent[5][c].parity;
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
    if (aux_expect.size() != 0)
      fail($sformatf("%0d auxiliary transfers missing", aux_expect.size()));
    if (event_expect.size() != 0) fail($sformatf("%0d events missing", event_expect.size()));
    if (rejoins_seen < 10) fail($sformatf("only %0d rejoins", rejoins_seen));

    // stimulus coverage of the auxiliary values
    for (int k = 0; k < NUM_BINS; k++)
    if (bins_seen[k] == 0) fail($sformatf("no first leading edge at bin %0d", k));
    if ((oot_seen == 0) || (oot_empty_seen == 0))
      fail($sformatf("out-of-time counts: %0d non-zero, %0d zero", oot_seen, oot_empty_seen));
    for (int j = 0; j < NUM_COINC; j++) begin
      if ((coinc_set_seen[j] == 0) || (coinc_clear_seen[j] == 0))
        fail($sformatf("pair %0d: %0d set, %0d clear", j, coinc_set_seen[j], coinc_clear_seen[j]));
    end
    for (int kind = 0; kind < 3; kind++)
    if (pair_kind_seen[kind] == 0) fail($sformatf("no pair of kind %0d", kind));
    if (scanned_err_seen == 0) fail("no scanned port in error");
    if ((group_oot_seen == 0) || (group_oot_shared_seen == 0) || (group_oot_err_seen == 0))
      fail($sformatf(
           "out-of-time group counts: %0d non-zero, %0d with a shared channel, %0d ports in error",
           group_oot_seen,
           group_oot_shared_seen,
           group_oot_err_seen
           ));
    if (strikes_done != strikes.size())
      fail($sformatf("%0d of %0d reducer strikes made", strikes_done, strikes.size()));
    if ((partial_bin_struck[0] == 0) || (partial_bin_struck[1] == 0) || (partial_bin_struck[2] == 0))
      fail($sformatf(
           "bin count strikes: %0d summed, %0d not scanned, %0d in error",
           partial_bin_struck[0],
           partial_bin_struck[1],
           partial_bin_struck[2]
           ));
    if ((partial_oot_struck[0] == 0) || (partial_oot_struck[2] == 0))
      fail($sformatf(
           "out-of-time count strikes: %0d summed, %0d in error",
           partial_oot_struck[0],
           partial_oot_struck[2]
           ));
    $display("%0d crossings, %0d port-crossings in error, %0d rejoins, %0d group hits", CROSSINGS,
             port_errors_seen, rejoins_seen, hits_seen);
    $display("auxiliary: %0d scanned port-crossings in error, coincidences set %0d %0d %0d %0d",
             scanned_err_seen, coinc_set_seen[0], coinc_set_seen[1], coinc_set_seen[2],
             coinc_set_seen[3]);
    $display("out of time: %0d non-zero group counts, %0d with a shared channel, %0d ports in error",
             group_oot_seen, group_oot_shared_seen, group_oot_err_seen);
    if (errors == 0) $display("RESULT: PASS tb_ports");
    else $display("RESULT: FAIL tb_ports (%0d errors)", errors);
    $finish;
  end

endmodule
