// Smoke test of the mu unit against a bunch-level model over a few nibbles.
module tb_mu;
  import ulm_pkg::*;
  import ulm_mu_pkg::*;

  localparam int ORBIT = 80;
  localparam int NSIZE = 8;
  localparam int SMALL_NSIZE = NSIZE_SCAN_MIN;  // 16 orbits, scan mode only
  localparam int SMALL_NIBBLES = 4;
  localparam int GAP_CROSSINGS = 24;
  localparam int NIBBLES = 7;
  localparam int WATCHDOG = 400_000;
  localparam int STRAY_GROUP = 5;
  localparam int FLAGGED_PORT = 2;
  localparam int BAD_PORT = 6;  // uncorrectable and poisoned words
  localparam int IMPLAUSIBLE_PORT = 7;
  localparam int SATURATING_PORT = 6;  // this port and above see N0 = 0
  localparam int SWEEP_NIBBLE = 5;
  localparam int SHORT_NIBBLE = 2;  // crossings of 11 cycles
  localparam int STRAY_MASK_BIT = 4 * NUM_GROUPS + STRAY_GROUP;  // mask above the counters
  localparam int PROGRESS_MARGIN = 32;  // crossings beyond the orbit from readout start to idle
  localparam int SINGLE_GROUP = 13;  // alone in template 2
  localparam int CLASS_EMPTY_BUNCH = 37;  // excluded word of the bad port, so class 1 is empty
  localparam int SELECTION_NIBBLE = 5;  // template selection written during its readout

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ulm_ctx_if ctx_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_rdo_if rdo ();
  ulm_coef_if coef ();
  ulm_fill_if fill ();
  ulm_slot_if slot ();
  ulm_cls_if cls ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_rcv_if rcv ();

  ulm_mu dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .rdo  (rdo),
      .coef (coef),
      .fill (fill),
      .slot (slot),
      .cls  (cls),
      .err  (err),
      .stat (stat),
      .rcv  (rcv)
  );

  int errors = 0;
  int cycles = 0;

  // MODEL STATE
  int recip[NUM_GROUPS+1];
  int gain[NUM_GROUPS];
  bit stray_mask[NUM_GROUPS];
  int strike[NUM_GROUPS];
  int zc[ORBIT][NUM_GROUPS];
  int hs[ORBIT][NUM_GROUPS];
  ulm_ecc_e ecc[ORBIT][NUM_PORTS];
  bit excluded[ORBIT][NUM_PORTS];
  int expect_raw[ORBIT];
  bit expect_flag[ORBIT];
  longint expect_int[2*NUM_GROUPS];
  logic [NUM_GROUPS-1:0] expect_mask;
  int expect_excluded;
  int expect_saturated;
  int expect_used[ORBIT];
  int expect_class_n[ORBIT][NUM_TEMPLATES];
  int expect_class_a[ORBIT][NUM_TEMPLATES];
  logic [NUM_GROUPS-1:0][TPL_W-1:0] model_selection;  // taken at the readout start
  bit all_template0;
  int class_empty_bunches[NUM_TEMPLATES];  // bunches with valid groups, none of them in class t
  int empty_bunches;  // bunches without a valid group

  // OBSERVED
  int got_writes;
  int got_class_writes;
  int got_class_addr[ORBIT];
  int got_class_n[ORBIT][NUM_TEMPLATES];
  int got_class_a[ORBIT][NUM_TEMPLATES];
  int got_class_starts;
  int got_class_tag;
  int got_raw[ORBIT];
  bit got_flag[ORBIT];
  int got_addr[ORBIT];
  int got_slot[ORBIT];
  longint got_int[2*NUM_GROUPS];
  int got_int_writes;
  int got_done;
  int got_done_slot;
  logic [NUM_GROUPS-1:0] got_done_mask;
  int got_excluded;
  int got_saturated;
  int got_coef_events;
  int coef_event_addr;
  int done_cycle;
  int readout_end_cycle;
  int worst_latency = 0;
  int offered_slot = 0;
  bit slot_free = 1'b1;
  int disagree_addr = -1;
  logic [5*NUM_GROUPS-1:0] upset;  // stray mask and strike counters
  int crossing_cycles = NUM_PHASES;  // 11 while the sequencer skips the free phase
  int nsize = NSIZE;
  int orbits = 1 << NSIZE;

  // INJECTED FAULTS
  int bad_gain_group = -1;  // gain copy failing parity for the whole readout
  int class_upset_bunch = -1;  // class count of the second bunch copy flipped
  logic [NUM_TEMPLATES-1:0][COUNT_W-1:0] upset_class_count;
  logic [NUM_GROUPS-1:0][TPL_W-1:0] upset_selection;
  int poison_mu_group = -1;  // integral failing parity during the readout
  int poison_hit_group = -1;
  bit stray_frozen = 1'b0;  // the unit faults, so the stray state keeps its values
  bit suppress_done = 1'b0;  // readout never ends, which stalls the unit
  bit fault_expected = 1'b0;
  logic [31:0] expect_parity_a[$];  // in order of arrival
  logic [NUM_GROUPS-1:0][GAIN_W-1:0] upset_gains;
  logic [NUM_GROUPS-1:0][17:0] upset_low;
  logic [NUM_GROUPS-1:0][13:0] upset_high;
  logic [8:0] upset_control;
  logic [1:0][8:0] upset_fraction;
  logic [2:0] upset_count;
  int got_parity;
  logic [31:0] got_parity_a[$];
  logic [31:0] got_parity_b[$];
  logic [NTAG_W-1:0] got_parity_tag[$];

  `include "ulm_log_reference.svh"

  function automatic int model_gained(input int n0, input int group_gain);
    longint scaled;
    if (n0 == 0) return int'(MU_SAT);
    scaled = (longint'(model_mu(nsize, n0)) * group_gain + 8192) >>> 14;
    return (scaled > 65535) ? 65535 : int'(scaled);
  endfunction

  // NIBBLE MODEL
  task automatic model_nibble(input logic [NUM_PORTS-1:0] port_flags, input bit nib_bad);
    bit nibble_valid[NUM_GROUPS];
    bit port_excluded[NUM_PORTS];
    bit clean[NUM_GROUPS];
    longint clean_values[$];
    int clean_count;
    expect_excluded  = 0;
    expect_saturated = 0;
    for (int i = 0; i < 2 * NUM_GROUPS; i++) expect_int[i] = 0;
    for (int p = 0; p < NUM_PORTS; p++) port_excluded[p] = 1'b0;
    model_selection = cfg_bus.cfg.template_sel;
    all_template0   = (model_selection == '0);
    empty_bunches   = 0;
    for (int t = 0; t < NUM_TEMPLATES; t++) class_empty_bunches[t] = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      nibble_valid[g] = cfg_bus.cfg.group_enable[g] && !stray_mask[g]
          && !port_flags[g/GROUPS_PER_PORT] && !nib_bad;
      expect_mask[g] = nibble_valid[g];
    end
    for (int b = 0; b < ORBIT; b++) begin
      longint sum;
      longint class_sum[NUM_TEMPLATES];
      int used;
      bit untrusted;
      bit saturated;
      for (int p = 0; p < NUM_PORTS; p++) begin
        excluded[b][p] = (ecc[b][p] == ECC_UNCORR) || (ecc[b][p] == ECC_POISON);
        for (int j = 0; j < GROUPS_PER_PORT; j++) begin
          int g;
          g = GROUPS_PER_PORT * p + j;
          if (zc[b][g] > orbits || hs[b][g] < orbits - zc[b][g]
              || hs[b][g] > 16 * (orbits - zc[b][g])) begin
            excluded[b][p] = 1'b1;
          end
        end
        if (excluded[b][p]) begin
          expect_excluded++;
          port_excluded[p] = 1'b1;
        end
      end
      sum  = 0;
      used = 0;
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        class_sum[t] = 0;
        expect_class_n[b][t] = 0;
      end
      untrusted = 1'b0;
      saturated = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        bit word_out;
        int value;
        word_out = excluded[b][g/GROUPS_PER_PORT];
        value = model_gained(zc[b][g], gain[g]);
        if (!word_out) begin
          expect_int[2*g] += longint'(value);
          expect_int[2*g+1] += longint'(hs[b][g]);
        end
        if (g == bad_gain_group) begin
          untrusted = 1'b1;
        end else if (nibble_valid[g]) begin
          if (word_out || zc[b][g] == 0) untrusted = 1'b1;
          if (!word_out && zc[b][g] == 0) saturated = 1'b1;
          if (!word_out && zc[b][g] != 0) begin
            int t;
            t = int'(model_selection[g]);
            sum += longint'(value);
            used++;
            class_sum[t] += longint'(value);
            expect_class_n[b][t]++;
          end
        end
      end
      if (used == 0) expect_raw[b] = 0;
      else begin
        longint average;
        average = (sum * recip[used] + 32768) >>> 16;
        expect_raw[b] = (average > 65535) ? 65535 : int'(average);
      end
      expect_flag[b] = untrusted || b == class_upset_bunch;
      expect_used[b] = used;
      if (used == 0) empty_bunches++;
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        if (expect_class_n[b][t] == 0) begin
          expect_class_a[b][t] = expect_raw[b];
          if (used != 0) class_empty_bunches[t]++;
        end else begin
          longint average;
          average = (class_sum[t] * recip[expect_class_n[b][t]] + 32768) >>> 16;
          expect_class_a[b][t] = (average > 65535) ? 65535 : int'(average);
        end
      end
      if (saturated) expect_saturated++;
    end

    if (bad_gain_group >= 0) begin
      expect_int[2*bad_gain_group]   = longint'(INT_POISON);
      expect_int[2*bad_gain_group+1] = longint'(INT_POISON);
    end
    if (poison_mu_group >= 0) expect_int[2*poison_mu_group] = longint'(INT_POISON);
    if (poison_hit_group >= 0) expect_int[2*poison_hit_group+1] = longint'(INT_POISON);

    // stray update
    if (stray_frozen) return;
    clean_count = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      clean[g] = cfg_bus.cfg.group_enable[g] && !port_flags[g/GROUPS_PER_PORT]
          && !port_excluded[g/GROUPS_PER_PORT] && !nib_bad && g != bad_gain_group
          && g != poison_mu_group && g != poison_hit_group;
      if (clean[g]) begin
        clean_values.push_back(expect_int[2*g]);
        clean_count++;
      end
    end
    if (clean_count >= 1 && clean_count >= int'(cfg_bus.cfg.stray_min_clean)) begin
      longint median;
      longint band;
      int strikes;
      clean_values.sort();
      median = clean_values[(clean_count-1)/2];
      band = (median * longint'(cfg_bus.cfg.stray_frac)) >>> 8;
      strikes = int'(cfg_bus.cfg.stray_strikes);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        longint distance;
        bit in_band;
        if (!clean[g]) continue;
        distance = expect_int[2*g] - median;
        if (distance < 0) distance = -distance;
        in_band = (distance <= band);
        if (strikes == 0) begin
          stray_mask[g] = 1'b0;
          strike[g] = 0;
        end else if (stray_mask[g] ? in_band : !in_band) begin
          strike[g]++;
          if (strike[g] == strikes) begin
            stray_mask[g] = !stray_mask[g];
            strike[g] = 0;
          end
        end else begin
          strike[g] = 0;
        end
      end
    end
  endtask

  // COEFFICIENT STORE
  int coef_state = 0;
  int coef_wait = 0;
  int coef_addr = 0;

  always @(posedge clk) begin
    coef.ack <= 1'b0;
    coef.disagree <= 1'b0;
    if (!rst_n) coef_state <= 0;
    else begin
      case (coef_state)
        0:
        if (coef.req) begin
          coef_wait  <= $urandom_range(0, 2);
          coef_addr  <= int'(coef.addr);
          coef_state <= 1;
        end
        1:
        if (coef_wait == 0) begin
          int word;
          word = coef_addr - COEF_GAIN_BASE;
          coef.ack <= 1'b1;
          coef.rdata <= {16'(gain[2*word+1]), 16'(gain[2*word])};
          coef.disagree <= (coef_addr == disagree_addr);
          coef_state <= 2;
        end else coef_wait <= coef_wait - 1;
        default: coef_state <= 0;
      endcase
    end
  end

  // FORMATTER SIDE
  assign fill.avail = slot_free;
  assign fill.free_slot = 1'(offered_slot);
  assign slot.rvalid = 1'b0;
  assign slot.rdata = '0;
  assign slot.rsbe = 1'b0;
  assign slot.rdbe = 1'b0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "RESULT: FAIL tb_mu (watchdog after %0d cycles)", cycles);
    if (rst_n && slot.req) begin
      if (!slot.we) begin
        errors++;
        $error("slot read from the mu unit");
      end else if (got_writes < ORBIT) begin
        got_addr[got_writes] = int'(slot.addr);
        got_raw[got_writes]  = int'(slot.wdata);
        got_flag[got_writes] = slot.wflag;
        got_slot[got_writes] = int'(slot.slot);
      end
      got_writes++;
      if (!cls.we && !fault_expected) begin
        errors++;
        $error("slot write of bunch %0d without class values", slot.addr);
      end
    end
    if (rst_n && cls.we) begin
      if (!slot.req || cls.bunch != slot.addr) begin
        errors++;
        $error("class values of bunch %0d beside slot request %0b of bunch %0d", cls.bunch,
               slot.req, slot.addr);
      end
      if (got_class_writes < ORBIT) begin
        got_class_addr[got_class_writes] = int'(cls.bunch);
        for (int t = 0; t < NUM_TEMPLATES; t++) begin
          got_class_n[got_class_writes][t] = int'(cls.data.n[t]);
          got_class_a[got_class_writes][t] = int'(cls.data.a[t]);
        end
      end
      got_class_writes++;
    end
    if (rst_n && cls.start) begin
      if (!fill.claim || !fill.avail) begin
        errors++;
        $error("class start without a successful claim");
      end
      got_class_starts++;
      got_class_tag = int'(cls.tag);
    end
    if (rst_n && fill.int_wr) begin
      got_int[int'(fill.int_idx)] = longint'(fill.int_data);
      got_int_writes++;
    end
    if (rst_n && fill.done) begin
      got_done++;
      got_done_slot = int'(fill.done_slot);
      got_done_mask = fill.done_mask;
      done_cycle = cycles;
    end
    if (rst_n && rdo.done) readout_end_cycle = cycles;
    if (rst_n && rcv.fault && !fault_expected) begin
      errors++;
      $error("unexpected fault, timeout %0b", rcv.timeout);
      fault_expected = 1'b1;
    end
    if (rst_n && err.valid) begin
      case (err.ev.code)
        EV_EXCLUDED:  got_excluded++;
        EV_SATURATED: got_saturated++;
        EV_COEF_LOAD: begin
          got_coef_events++;
          coef_event_addr = int'(err.ev.a);
        end
        EV_PARITY: begin
          got_parity++;
          got_parity_a.push_back(err.ev.a);
          got_parity_b.push_back(err.ev.b);
          got_parity_tag.push_back(err.ev.tag);
        end
        default: begin
          errors++;
          $error("unexpected event %s", err.ev.code.name());
        end
      endcase
    end
  end

  // CROSSINGS
  task automatic crossing(input int bunch, input bit restart, input bit discard, input int tag,
                          input bit soft_reset, input int readout_tag, input bit readout,
                          input logic [NUM_PORTS-1:0] port_flags, input bit nib_bad);
    for (int phase = 0; phase < crossing_cycles; phase++) begin
      @(negedge clk);
      ctx_bus.phase = PHASE_W'(phase);
      ctx_bus.xing = (phase == 0);
      ctx_bus.soft_reset = (phase == 0) && soft_reset;
      ctx_bus.ctx = '0;
      ctx_bus.ctx.bunch = BUNCH_W'(bunch);
      ctx_bus.ctx.tag = NTAG_W'(tag);
      ctx_bus.ctx.restart = restart;
      ctx_bus.ctx.discard = discard;
      ctx_bus.ctx.run = 1'b1;
      rdo.start = readout && bunch == 0 && phase == 0;
      rdo.tag = NTAG_W'(readout_tag);
      rdo.port_flags = port_flags;
      rdo.nib_bad = nib_bad;
      rdo.valid = 1'b0;
      rdo.done = readout && bunch == ORBIT - 1 && phase == 10 && !suppress_done;
      if (readout && phase >= 2 && phase < 2 + NUM_PORTS) begin
        int port;
        port = phase - 2;
        rdo.valid = 1'b1;
        rdo.bunch = BUNCH_W'(bunch);
        rdo.port = 3'(port);
        rdo.ecc = ecc[bunch][port];
        for (int j = 0; j < GROUPS_PER_PORT; j++) begin
          rdo.word[j].zc = ZC_W'(zc[bunch][GROUPS_PER_PORT*port+j]);
          rdo.word[j].hs = HS_W'(hs[bunch][GROUPS_PER_PORT*port+j]);
        end
      end
    end
  endtask

  task automatic idle_crossings(input int count, input int tag);
    for (int c = 0; c < count; c++) crossing(c, 1'b0, 1'b0, tag, 1'b0, 0, 1'b0, '0, 1'b0);
  endtask

  // DATA
  task automatic make_ecc(input int bunch);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int draw;
      draw = $urandom_range(0, 199);
      ecc[bunch][p] = (draw < 20) ? ECC_CORR : ECC_OK;
      if (p == BAD_PORT && draw >= 190) ecc[bunch][p] = (draw >= 195) ? ECC_UNCORR : ECC_POISON;
    end
  endtask

  task automatic make_data(input int nibble);
    for (int b = 0; b < ORBIT; b++) begin
      make_ecc(b);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int hit_crossings;
        if (g == STRAY_GROUP && (nibble == 0 || nibble == 1 || nibble == 6)) begin
          zc[b][g] = $urandom_range(20, 30);
        end else if (g / GROUPS_PER_PORT >= SATURATING_PORT && $urandom_range(0, 49) == 0) begin
          zc[b][g] = 0;
        end else begin
          zc[b][g] = $urandom_range(100, 120);
        end
        // leaves every count of used groups somewhere in the orbit
        if (nibble == SWEEP_NIBBLE && b % 2 == 1) zc[b][g] = $urandom_range(1, 2);
        if (nibble == SWEEP_NIBBLE && g < b % (NUM_GROUPS + 1)) zc[b][g] = 0;
        if (ecc[b][g/GROUPS_PER_PORT] == ECC_POISON) zc[b][g] = int'(ZC_POISON);
        hit_crossings = (zc[b][g] > orbits) ? 0 : orbits - zc[b][g];
        hs[b][g] = $urandom_range(hit_crossings, 4 * hit_crossings);
        if (g / GROUPS_PER_PORT == IMPLAUSIBLE_PORT)
          case ($urandom_range(
              0, 99
          ))
            0: hs[b][g] = 16 * hit_crossings + 1;
            1: hs[b][g] = hit_crossings - 1;
            2: zc[b][g] = orbits + 1;
            default: ;
          endcase
      end
    end
  endtask

  // Zero counts from 0 to N + 1 with hit sums on the plausibility limits and one past them. The
  // sweep gives every group of bunch b the count b mod (N + 2), so each count is seen by itself.
  task automatic make_small_data(input bit sweep);
    for (int b = 0; b < ORBIT; b++) begin
      make_ecc(b);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int hit_crossings;
        int draw;
        if (sweep) begin
          zc[b][g] = b % (orbits + 2);
        end else begin
          draw = $urandom_range(0, 199);
          if (draw < 10) zc[b][g] = 0;
          else if (draw < 20) zc[b][g] = orbits;
          else if (draw < 22) zc[b][g] = orbits + 1;
          else zc[b][g] = $urandom_range(1, orbits - 1);
        end
        if (ecc[b][g/GROUPS_PER_PORT] == ECC_POISON) zc[b][g] = int'(ZC_POISON);
        hit_crossings = (zc[b][g] > orbits) ? 0 : orbits - zc[b][g];
        if (sweep) begin
          hs[b][g] = ((b / (orbits + 2)) % 2 == 0) ? hit_crossings : 16 * hit_crossings;
        end else begin
          draw = $urandom_range(0, 199);
          if (draw == 0) hs[b][g] = 16 * hit_crossings + 1;
          else if (draw == 1) hs[b][g] = (hit_crossings == 0) ? 1 : hit_crossings - 1;
          else if (draw < 30) hs[b][g] = hit_crossings;
          else if (draw < 60) hs[b][g] = 16 * hit_crossings;
          else hs[b][g] = $urandom_range(hit_crossings, 16 * hit_crossings);
        end
      end
    end
  endtask

  // COMPARE
  // Class values are written in bunch order, so write b carries bunch b.
  task automatic check_class_write(input int nibble, input int write);
    bit wrong;
    wrong = (got_class_addr[write] != write);
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      if (got_class_n[write][t] != expect_class_n[write][t]
          || got_class_a[write][t] != expect_class_a[write][t]) begin
        wrong = 1'b1;
      end
    end
    if (wrong) begin
      errors++;
      $error(
          "nibble %0d class write %0d: bunch %0d n %0d %0d %0d %0d a %0d %0d %0d %0d, expected n %0d %0d %0d %0d a %0d %0d %0d %0d",
          nibble, write, got_class_addr[write], got_class_n[write][0], got_class_n[write][1],
          got_class_n[write][2], got_class_n[write][3], got_class_a[write][0],
          got_class_a[write][1], got_class_a[write][2], got_class_a[write][3],
          expect_class_n[write][0], expect_class_n[write][1], expect_class_n[write][2],
          expect_class_n[write][3], expect_class_a[write][0], expect_class_a[write][1],
          expect_class_a[write][2], expect_class_a[write][3]);
    end
    // with every group on template 0, class 0 is the bunch itself
    if (all_template0 && write < got_writes
        && (got_class_a[write][0] != got_raw[write] || got_class_n[write][0] != expect_used[write])) begin
      errors++;
      $error("nibble %0d bunch %0d on template 0: a %0d n %0d, raw %0d from %0d groups", nibble,
             write, got_class_a[write][0], got_class_n[write][0], got_raw[write],
             expect_used[write]);
    end
  endtask

  // The directed selections must reach the cases that they were made for.
  task automatic check_classes_reached(input int nibble);
    bit missed;
    missed = 1'b0;
    case (nibble)
      0: missed = !all_template0;
      1: for (int t = 0; t < NUM_TEMPLATES; t++) if (class_empty_bunches[t] == ORBIT) missed = 1'b1;
      2:
      missed = class_empty_bunches[1] == 0 || class_empty_bunches[1] == ORBIT
          || class_empty_bunches[3] != ORBIT - empty_bunches
          || expect_class_n[CLASS_EMPTY_BUNCH][1] != 0;
      3: missed = empty_bunches != ORBIT;
      SELECTION_NIBBLE: missed = empty_bunches == 0 || empty_bunches == ORBIT;
      SELECTION_NIBBLE + 1: missed = model_selection != late_selection();
      default: ;
    endcase
    if (missed) begin
      errors++;
      $error("nibble %0d: the class case of this nibble was not reached", nibble);
    end
  endtask

  task automatic check_nibble(input int nibble, input bit claimed, input int slot_index);
    int mask_bits;
    if (!claimed) begin
      if (got_class_writes != 0 || got_class_starts != 0) begin
        errors++;
        $error("nibble %0d dropped, but %0d class writes and %0d class starts", nibble,
               got_class_writes, got_class_starts);
      end
      if (got_writes != 0 || got_int_writes != 0 || got_done != 0) begin
        errors++;
        $error("nibble %0d dropped, but %0d slot writes, %0d integral writes, %0d done", nibble,
               got_writes, got_int_writes, got_done);
      end
    end else begin
      if (got_writes != ORBIT) begin
        errors++;
        $error("nibble %0d: %0d slot writes", nibble, got_writes);
      end
      if (got_class_starts != 1 || got_class_tag != nibble % NUM_MAPS
          || got_class_writes != ORBIT) begin
        errors++;
        $error("nibble %0d: %0d class starts, tag %0d, %0d class writes", nibble, got_class_starts,
               got_class_tag, got_class_writes);
      end
      for (int b = 0; b < ORBIT && b < got_class_writes; b++) check_class_write(nibble, b);
      for (int b = 0; b < ORBIT && b < got_writes; b++) begin
        if (got_addr[b] != b || got_slot[b] != slot_index || got_raw[b] != expect_raw[b]
            || got_flag[b] != expect_flag[b]) begin
          errors++;
          $error(
              "nibble %0d write %0d: slot %0d bunch %0d raw %0d flag %0d, expected bunch %0d raw %0d flag %0d",
              nibble, b, got_slot[b], got_addr[b], got_raw[b], got_flag[b], b, expect_raw[b],
              expect_flag[b]);
        end
      end
      if (got_int_writes != 2 * NUM_GROUPS) begin
        errors++;
        $error("nibble %0d: %0d integral writes", nibble, got_int_writes);
      end
      for (int i = 0; i < 2 * NUM_GROUPS; i++) begin
        if (got_int[i] != expect_int[i]) begin
          errors++;
          $error("nibble %0d integral %0d: %0d, expected %0d", nibble, i, got_int[i],
                 expect_int[i]);
        end
      end
      if (got_done != 1 || got_done_slot != slot_index || got_done_mask != expect_mask) begin
        errors++;
        $error("nibble %0d: %0d done, slot %0d mask %h, expected mask %h", nibble, got_done,
               got_done_slot, got_done_mask, expect_mask);
      end else if (done_cycle - readout_end_cycle > worst_latency) begin
        worst_latency = done_cycle - readout_end_cycle;
      end
    end
    if (got_parity_a != expect_parity_a) begin
      errors++;
      $error("nibble %0d: %0d parity events, expected %0d", nibble, got_parity,
             expect_parity_a.size());
    end
    foreach (got_parity_a[i]) begin
      if (got_parity_b[i] != 0 || got_parity_tag[i] != NTAG_W'(nibble)) begin
        errors++;
        $error("nibble %0d: parity event a %h b %h tag %0d", nibble, got_parity_a[i],
               got_parity_b[i], got_parity_tag[i]);
      end
    end
    if (got_excluded != expect_excluded || got_saturated != expect_saturated) begin
      errors++;
      $error("nibble %0d: %0d excluded and %0d saturated events, expected %0d and %0d", nibble,
             got_excluded, got_saturated, expect_excluded, expect_saturated);
    end
    mask_bits = 0;
    for (int g = 0; g < NUM_GROUPS; g++) mask_bits += stray_mask[g];
    $display(
        "nibble %0d: %0s, %0d excluded words, %0d saturated bunches, stray mask after %0d groups (group %0d %0b)",
        nibble, claimed ? "claimed" : "dropped", expect_excluded, expect_saturated, mask_bits,
        STRAY_GROUP, stray_mask[STRAY_GROUP]);
    $display(
        "nibble %0d: selection %h, %0d bunches without a valid group, classes empty at %0d %0d %0d %0d others",
        nibble, model_selection, empty_bunches, class_empty_bunches[0], class_empty_bunches[1],
        class_empty_bunches[2], class_empty_bunches[3]);
  endtask

  task automatic clear_observed();
    got_writes = 0;
    got_class_writes = 0;
    got_class_starts = 0;
    got_class_tag = -1;
    got_int_writes = 0;
    got_done = 0;
    got_excluded = 0;
    got_saturated = 0;
    got_parity = 0;
    got_parity_a.delete();
    got_parity_b.delete();
    got_parity_tag.delete();
    for (int i = 0; i < 2 * NUM_GROUPS; i++) got_int[i] = -1;
  endtask

  // FAULT SCENARIOS
  // An upset is a force released at once, so the register keeps the flipped value until its
  // next write, as after a real flip.
  function automatic logic [31:0] parity_address(input int field, input int group);
    return {4'(UNIT_MU), 4'(field), 24'(group)};
  endfunction

  task automatic readout(input int nibble);
    for (int b = 0; b < ORBIT; b++) begin
      crossing(b, 1'b1, 1'b0, (nibble + 1) % NUM_MAPS, 1'b0, nibble % NUM_MAPS, 1'b1, '0, 1'b0);
    end
  endtask

  task automatic healthy_nibble(input int nibble);
    make_data(nibble);
    run_nibble(nibble);
  endtask

  task automatic run_nibble(input int nibble);
    int slot_index;
    slot_index = offered_slot;
    model_nibble('0, 1'b0);
    clear_observed();
    readout(nibble);
    idle_crossings(GAP_CROSSINGS, (nibble + 1) % NUM_MAPS);
    check_nibble(nibble, 1'b1, slot_index);
    offered_slot = 1 - offered_slot;
    expect_parity_a.delete();
    if (!stat.mu_idle) begin
      errors++;
      $error("mu unit not idle after nibble %0d", nibble);
    end
  endtask

  task automatic upset_gain(input int group, input int bit_index);
    @(negedge clk);
    upset_gains = dut.u_gains.gains;
    upset_gains[group][bit_index] = !upset_gains[group][bit_index];
    force dut.u_gains.gains = upset_gains;
    release dut.u_gains.gains;
  endtask

  task automatic wait_bunch(input int bunch);
    @(negedge clk iff (rdo.valid && int'(rdo.bunch) == bunch));
  endtask

  // The faulted nibble keeps its correct slot writes up to the fault and writes nothing after.
  task automatic check_faulted(input int nibble, input bit timeout, input int min_writes,
                               input int max_writes);
    if (!rcv.fault || rcv.timeout != timeout || int'(rcv.tag) != nibble % NUM_MAPS) begin
      errors++;
      $error("nibble %0d: fault %0b timeout %0b tag %0d, expected fault, timeout %0b, tag %0d",
             nibble, rcv.fault, rcv.timeout, rcv.tag, timeout, nibble % NUM_MAPS);
    end
    if (got_writes < min_writes || got_writes > max_writes || got_int_writes != 0
        || got_done != 0) begin
      errors++;
      $error(
          "nibble %0d faulted: %0d slot writes (%0d to %0d expected), %0d integral writes, %0d done",
          nibble, got_writes, min_writes, max_writes, got_int_writes, got_done);
    end
    for (int b = 0; b < got_writes && b < ORBIT; b++) begin
      if (got_addr[b] != b || got_raw[b] != expect_raw[b] || got_flag[b] != expect_flag[b]) begin
        errors++;
        $error(
            "nibble %0d faulted, write %0d: bunch %0d raw %0d flag %0d, expected raw %0d flag %0d",
            nibble, b, got_addr[b], got_raw[b], got_flag[b], expect_raw[b], expect_flag[b]);
      end
    end
    if (got_class_starts != 1 || got_class_tag != nibble % NUM_MAPS
        || got_class_writes > got_writes || got_class_writes + 1 < got_writes) begin
      errors++;
      $error("nibble %0d faulted: %0d class starts, tag %0d, %0d class writes", nibble,
             got_class_starts, got_class_tag, got_class_writes);
    end
    for (int b = 0; b < got_class_writes && b < ORBIT; b++) check_class_write(nibble, b);
    $display("nibble %0d: faulted (timeout %0b) after %0d slot writes", nibble, rcv.timeout,
             got_writes);
  endtask

  // The reinit returns the unit to idle in the next cycle with its stray state kept.
  task automatic reinit_unit(input int nibble);
    @(negedge clk);
    rcv.reinit = 1'b1;
    @(negedge clk);
    rcv.reinit = 1'b0;
    if (rcv.fault || dut.state != dut.S_IDLE || dut.u_stray.busy) begin
      errors++;
      $error("nibble %0d: unit not idle after the reinit", nibble);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (dut.stray_mask[g] != stray_mask[g]) begin
        errors++;
        $error("nibble %0d: stray mask bit %0d changed by the fault", nibble, g);
      end
    end
    fault_expected = 1'b0;
  endtask

  task automatic fault_scenarios();
    int nibble;
    int count;
    nibble = NIBBLES;

    // upset gain copy: every bunch untrusted, the group left out and its integrals poisoned
    upset_gain(9, 3);
    bad_gain_group = 9;
    expect_parity_a.push_back(parity_address(PARITY_GAIN, 9));
    healthy_nibble(nibble++);
    bad_gain_group = -1;

    // the reload after the restart orbit repairs the copy
    healthy_nibble(nibble++);

    // upset class count in the second bunch copy marks its bunch only, and an upset selection copy
    // is outvoted
    class_upset_bunch = ORBIT / 2;
    fork
      healthy_nibble(nibble++);
      begin
        wait_bunch(ORBIT / 4);
        upset_selection = dut.u_selection.g_copy[2].u_copy.state;
        upset_selection[SINGLE_GROUP] = ~upset_selection[SINGLE_GROUP];
        force dut.u_selection.g_copy[2].u_copy.state = upset_selection;
        release dut.u_selection.g_copy[2].u_copy.state;
        @(negedge clk iff (dut.g_bunch[1].u_bunch.closed_valid
                           && int'(dut.g_bunch[1].u_bunch.closed.bunch) == class_upset_bunch));
        upset_class_count = dut.g_bunch[1].u_bunch.closed_class_count;
        upset_class_count[1][0] = !upset_class_count[1][0];
        force dut.g_bunch[1].u_bunch.closed_class_count = upset_class_count;
        release dut.g_bunch[1].u_bunch.closed_class_count;
      end
    join
    class_upset_bunch = -1;

    // upset integrals, and one copy of the progress counter that must not fault the unit
    poison_mu_group  = 3;
    poison_hit_group = 20;
    expect_parity_a.push_back(parity_address(PARITY_MU_INTEGRAL, 3));
    expect_parity_a.push_back(parity_address(PARITY_HIT_INTEGRAL, 20));
    fork
      healthy_nibble(nibble++);
      begin
        wait_bunch(40);
        upset_low = dut.u_integ.mu_low;
        upset_low[3][5] = !upset_low[3][5];
        force dut.u_integ.mu_low = upset_low;
        release dut.u_integ.mu_low;
        wait_bunch(50);
        upset_high = dut.u_integ.hit_high;
        upset_high[20][0] = !upset_high[20][0];
        force dut.u_integ.hit_high = upset_high;
        release dut.u_integ.hit_high;
        wait_bunch(60);
        force dut.u_guard.u_crossings.g_copy[0].u_copy.state = '1;
        release dut.u_guard.u_crossings.g_copy[0].u_copy.state;
      end
    join
    poison_mu_group  = -1;
    poison_hit_group = -1;
    healthy_nibble(nibble++);

    // upset fraction copy of the stray limit: the update of that readout is skipped
    stray_frozen = 1'b1;
    expect_parity_a.push_back(parity_address(PARITY_STRAY, 0));
    fork
      healthy_nibble(nibble++);
      begin
        @(negedge clk iff dut.u_stray.state == dut.u_stray.S_PRODUCTS);
        upset_fraction = dut.u_stray.fraction_q;
        upset_fraction[1][2] = !upset_fraction[1][2];
        force dut.u_stray.fraction_q = upset_fraction;
        release dut.u_stray.fraction_q;
      end
    join
    stray_frozen = 1'b0;
    healthy_nibble(nibble++);

    // S_RUN flipped to S_FINISH in the middle of the readout
    make_data(nibble);
    stray_frozen = 1'b1;
    model_nibble('0, 1'b0);
    clear_observed();
    fault_expected = 1'b1;
    fork
      readout(nibble);
      begin
        wait_bunch(40);
        upset_control = dut.u_control.q;
        upset_control[8] = !upset_control[8];
        force dut.u_control.q = upset_control;
        release dut.u_control.q;
      end
    join
    idle_crossings(GAP_CROSSINGS, (nibble + 1) % NUM_MAPS);
    check_faulted(nibble, 1'b0, 30, 40);
    stray_frozen = 1'b0;
    reinit_unit(nibble++);
    healthy_nibble(nibble++);

    // a readout that never ends passes the progress bound
    make_data(nibble);
    stray_frozen = 1'b1;
    model_nibble('0, 1'b0);
    clear_observed();
    fault_expected = 1'b1;
    suppress_done  = 1'b1;
    readout(nibble);
    suppress_done = 1'b0;
    count = ORBIT;
    while (!rcv.fault && count < ORBIT + 2 * PROGRESS_MARGIN) begin
      idle_crossings(1, (nibble + 1) % NUM_MAPS);
      count++;
    end
    if (count < ORBIT + PROGRESS_MARGIN || count > ORBIT + PROGRESS_MARGIN + 2) begin
      errors++;
      $error("nibble %0d: timeout after %0d crossings, expected %0d", nibble, count,
             ORBIT + PROGRESS_MARGIN + 1);
    end
    check_faulted(nibble, 1'b1, ORBIT, ORBIT);
    // the gain load after the restart orbit waits for the fault, so give it time to finish
    idle_crossings(GAP_CROSSINGS, (nibble + 1) % NUM_MAPS);
    stray_frozen = 1'b0;
    reinit_unit(nibble++);
    healthy_nibble(nibble++);

    // unreachable stray state while the integrals are written
    make_data(nibble);
    stray_frozen = 1'b1;
    model_nibble('0, 1'b0);
    clear_observed();
    fault_expected = 1'b1;
    fork
      readout(nibble);
      begin
        @(negedge clk iff dut.u_stray.busy);
        force dut.u_stray.u_control.q = '1;
        release dut.u_stray.u_control.q;
      end
    join
    idle_crossings(GAP_CROSSINGS, (nibble + 1) % NUM_MAPS);
    check_faulted(nibble, 1'b0, ORBIT, ORBIT);
    stray_frozen = 1'b0;
    reinit_unit(nibble++);
    healthy_nibble(nibble++);

    // a counter upset while no nibble is in processing is reported with the last tag
    fault_expected = 1'b1;
    @(negedge clk);
    upset_count = dut.g_front[0].u_front.u_read_count.q ^ 3'b100;
    force dut.g_front[0].u_front.u_read_count.q = upset_count;
    release dut.g_front[0].u_front.u_read_count.q;
    idle_crossings(2, (nibble + 1) % NUM_MAPS);
    if (!rcv.fault || rcv.timeout || int'(rcv.tag) != (nibble - 1) % NUM_MAPS) begin
      errors++;
      $error("idle upset: fault %0b timeout %0b tag %0d", rcv.fault, rcv.timeout, rcv.tag);
    end

    // a readout that starts while the unit is faulted still claims, but writes nothing
    make_data(nibble);
    clear_observed();
    readout(nibble);
    idle_crossings(GAP_CROSSINGS, (nibble + 1) % NUM_MAPS);
    if (got_writes != 0 || got_class_writes != 0 || got_class_starts != 0) begin
      errors++;
      $error("readout while faulted: %0d slot writes, %0d class writes, %0d class starts",
             got_writes, got_class_writes, got_class_starts);
    end
    reinit_unit(nibble);
    healthy_nibble(nibble++);

    // a reinit three cycles after the fault, while the lanes still hold values, and the next
    // readout right after it
    make_data(nibble);
    stray_frozen = 1'b1;
    model_nibble('0, 1'b0);
    clear_observed();
    fault_expected = 1'b1;
    fork
      for (int b = 0; b <= ORBIT / 2; b++) begin
        crossing(b, 1'b1, 1'b0, (nibble + 1) % NUM_MAPS, 1'b0, nibble % NUM_MAPS, 1'b1, '0, 1'b0);
      end
      begin
        @(negedge clk iff (rdo.valid && int'(rdo.bunch) == ORBIT / 2 && rdo.port == 3'(NUM_PORTS - 1)));
        upset_control = dut.u_control.q;
        upset_control[8] = !upset_control[8];
        force dut.u_control.q = upset_control;
        release dut.u_control.q;
      end
    join
    check_faulted(nibble, 1'b0, ORBIT / 2 - 8, ORBIT / 2);
    stray_frozen = 1'b0;
    reinit_unit(nibble++);
    healthy_nibble(nibble++);
  endtask

  // SMALL NIBBLES
  // A new run at n = 4 after a soft reset, which also clears the stray state.
  task automatic small_nibbles();
    int saturated;
    int excluded;
    cfg_bus.cfg.scan_mode = 1'b1;
    cfg_bus.cfg.nibble_size = NSIZE_W'(SMALL_NSIZE);
    nsize = SMALL_NSIZE;
    orbits = 1 << SMALL_NSIZE;
    crossing(0, 1'b0, 1'b0, 0, 1'b1, 0, 1'b0, '0, 1'b0);
    for (int b = 0; b < ORBIT; b++) crossing(b, 1'b1, 1'b1, 0, 1'b0, 0, 1'b0, '0, 1'b0);
    idle_crossings(GAP_CROSSINGS, 0);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      stray_mask[g] = 1'b0;
      strike[g] = 0;
    end

    saturated = 0;
    excluded  = 0;
    for (int nibble = 0; nibble < SMALL_NIBBLES; nibble++) begin
      make_small_data(nibble == 0);
      run_nibble(nibble);
      saturated += expect_saturated;
      excluded += expect_excluded;
    end

    // saturation and exclusion both reached
    if (saturated == 0 || excluded == 0) begin
      errors++;
      $error("n %0d: %0d saturated bunches and %0d excluded words over %0d nibbles", nsize,
             saturated, excluded, SMALL_NIBBLES);
    end
  endtask

  // TEMPLATE SELECTIONS
  function automatic logic [NUM_GROUPS-1:0][TPL_W-1:0] selection(input int nibble);
    logic [NUM_GROUPS-1:0][TPL_W-1:0] chosen;
    chosen = '0;
    case (nibble)
      1: for (int g = 0; g < NUM_GROUPS; g++) chosen[g] = TPL_W'(g % NUM_TEMPLATES);
      2: begin
        // class 3 holds only the disabled group, so it is empty at every bunch
        chosen[SINGLE_GROUP] = TPL_W'(2);
        for (int j = 0; j < GROUPS_PER_PORT; j++) chosen[GROUPS_PER_PORT*BAD_PORT+j] = TPL_W'(1);
        chosen[NUM_GROUPS-1] = TPL_W'(3);
      end
      3, 4: for (int g = 0; g < NUM_GROUPS; g++) chosen[g] = TPL_W'($urandom_range(0, 3));
      SELECTION_NIBBLE: for (int g = 0; g < NUM_GROUPS; g++) chosen[g] = TPL_W'(g / 8);
      default: ;
    endcase
    return chosen;
  endfunction

  // written during the readout of SELECTION_NIBBLE, taken by the next one
  function automatic logic [NUM_GROUPS-1:0][TPL_W-1:0] late_selection();
    logic [NUM_GROUPS-1:0][TPL_W-1:0] chosen;
    for (int g = 0; g < NUM_GROUPS; g++) chosen[g] = TPL_W'(3 - (g + 1) % NUM_TEMPLATES);
    return chosen;
  endfunction

  // STIMULUS
  initial begin
    build_reference();
    recip[0] = 0;
    recip[1] = 65536;
    for (int c = 2; c <= NUM_GROUPS; c++) recip[c] = int'($floor(65536.0 / real'(c) + 0.5));
    for (int g = 0; g < NUM_GROUPS; g++) begin
      gain[g] = $urandom_range(15500, 17300);
      stray_mask[g] = 1'b0;
      strike[g] = 0;
    end
    gain[7] = 65535;
    gain[12] = 0;

    cfg_bus.cfg = '0;
    cfg_bus.cfg.group_enable = 32'h7FFF_FFFF;
    cfg_bus.cfg.orbit_len = LEN_W'(ORBIT);
    cfg_bus.cfg.nibble_size = NSIZE_W'(NSIZE);
    cfg_bus.cfg.stray_frac = 8'd38;
    cfg_bus.cfg.stray_strikes = 4'd2;
    cfg_bus.cfg.stray_min_clean = 6'd8;
    cfg_bus.ctrl = '0;
    ctx_bus.phase = '0;
    ctx_bus.xing = 1'b0;
    ctx_bus.soft_reset = 1'b0;
    ctx_bus.ctx = '0;
    rdo.start = 1'b0;
    rdo.valid = 1'b0;
    rdo.done = 1'b0;
    rdo.tag = '0;
    rdo.port_flags = '0;
    rdo.nib_bad = 1'b0;
    rdo.bunch = '0;
    rdo.port = '0;
    rdo.word = '0;
    rdo.ecc = ECC_OK;
    coef.ack = 1'b0;
    coef.rdata = '0;
    coef.disagree = 1'b0;
    rcv.reinit = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // run start: discard restart, then counting
    disagree_addr = COEF_GAIN_BASE + 3;
    clear_observed();
    got_coef_events = 0;
    for (int b = 0; b < ORBIT; b++) crossing(b, 1'b1, 1'b1, 0, 1'b0, 0, 1'b0, '0, 1'b0);
    idle_crossings(GAP_CROSSINGS, 0);
    if (got_coef_events != 1 || coef_event_addr != COEF_GAIN_BASE + 3) begin
      errors++;
      $error("%0d coefficient events at %0d, expected one at %0d", got_coef_events,
             coef_event_addr, COEF_GAIN_BASE + 3);
    end
    disagree_addr = -1;

    for (int nibble = 0; nibble < NIBBLES; nibble++) begin
      logic [NUM_PORTS-1:0] port_flags;
      bit nib_bad;
      bit claimed;
      int slot_index;
      port_flags = (nibble == 1) ? NUM_PORTS'(1 << FLAGGED_PORT) : '0;
      nib_bad = (nibble == 3);
      slot_free = (nibble != 4);
      claimed = slot_free;
      slot_index = offered_slot;
      crossing_cycles = (nibble == SHORT_NIBBLE) ? NUM_PHASES - 1 : NUM_PHASES;
      if (nibble != SELECTION_NIBBLE + 1) cfg_bus.cfg.template_sel = selection(nibble);
      make_data(nibble);
      if (nibble == 2) ecc[CLASS_EMPTY_BUNCH][BAD_PORT] = ECC_UNCORR;
      model_nibble(port_flags, nib_bad);
      clear_observed();
      fork
        for (int b = 0; b < ORBIT; b++) begin
          crossing(b, 1'b1, 1'b0, (nibble + 1) % NUM_MAPS, 1'b0, nibble % NUM_MAPS, 1'b1,
                   port_flags, nib_bad);
        end
        if (nibble == SELECTION_NIBBLE) begin
          wait_bunch(ORBIT / 2);
          cfg_bus.cfg.template_sel = late_selection();
        end
      join
      crossing_cycles = NUM_PHASES;
      idle_crossings(GAP_CROSSINGS, (nibble + 1) % NUM_MAPS);
      check_nibble(nibble, claimed, slot_index);
      check_classes_reached(nibble);
      if (claimed) offered_slot = 1 - offered_slot;
      if (!stat.mu_idle) begin
        errors++;
        $error("mu unit not idle after nibble %0d", nibble);
      end

      // an upset in one copy of the stray state is outvoted and rewritten
      if (nibble == 1) begin
        @(negedge clk);
        upset = dut.u_stray.u_state.g_copy[1].u_copy.state;
        upset[STRAY_MASK_BIT] = !upset[STRAY_MASK_BIT];
        force dut.u_stray.u_state.g_copy[1].u_copy.state = upset;
        @(negedge clk);
        if (dut.u_stray.u_state.g_copy[1].u_copy.state == dut.u_stray.u_state.g_copy[0].u_copy.state) begin
          errors++;
          $error("upset was not injected into the stray copy");
        end
        release dut.u_stray.u_state.g_copy[1].u_copy.state;
        repeat (2) @(negedge clk);
        if (dut.u_stray.u_state.g_copy[1].u_copy.state != dut.u_stray.u_state.g_copy[0].u_copy.state) begin
          errors++;
          $error("upset in one stray copy was not rewritten");
        end
      end

      // soft reset before the last nibble clears the stray state
      if (nibble == NIBBLES - 2) begin
        crossing(0, 1'b0, 1'b0, 0, 1'b1, 0, 1'b0, '0, 1'b0);
        for (int b = 0; b < ORBIT; b++) crossing(b, 1'b1, 1'b1, 0, 1'b0, 0, 1'b0, '0, 1'b0);
        idle_crossings(GAP_CROSSINGS, 0);
        for (int g = 0; g < NUM_GROUPS; g++) begin
          stray_mask[g] = 1'b0;
          strike[g] = 0;
        end
      end
    end

    fault_scenarios();
    small_nibbles();

    $display("latency from readout done to fill done %0d cycles, worst input buffer level %0d",
             worst_latency, dut.u_checker.worst_level);
    if (errors == 0) $display("RESULT: PASS tb_mu");
    else $display("RESULT: FAIL tb_mu (%0d errors)", errors);
    $finish;
  end

endmodule
