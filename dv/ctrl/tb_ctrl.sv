`timescale 1ns / 1fs

// One copy of the triplicated orbit length register, flipped by the upset test
`ifndef TB_ORBIT_LEN_COPY
`define TB_ORBIT_LEN_COPY dut.u_regfile.u_config.u_orbit_len.g_copy[0].u_copy.state
`endif

// One copy of a triplicated register inverted until its release
`define TB_FORCE_COPY(BASE, GEN, K) \
  case (K) \
    0: begin \
      flip_value = 128'(BASE.GEN[0].u_copy.state); \
      force BASE.GEN[0].u_copy.state = ~flip_value; \
    end \
    1: begin \
      flip_value = 128'(BASE.GEN[1].u_copy.state); \
      force BASE.GEN[1].u_copy.state = ~flip_value; \
    end \
    default: begin \
      flip_value = 128'(BASE.GEN[2].u_copy.state); \
      force BASE.GEN[2].u_copy.state = ~flip_value; \
    end \
  endcase

`define TB_RELEASE_COPY(BASE, GEN, K) \
  case (K) \
    0: release BASE.GEN[0].u_copy.state; \
    1: release BASE.GEN[1].u_copy.state; \
    default: release BASE.GEN[2].u_copy.state; \
  endcase

module tb_ctrl;

  // CONSTANTS
  localparam int NumSlots = `ifdef ULM_NUM_SLOTS `ULM_NUM_SLOTS `else 4096 `endif;
  localparam int NumPorts = 8;
  localparam int FillWords = (NumSlots + 31) / 32;
  localparam int ChipA = 1;
  localparam int ChipB = 2;
  localparam longint WatchdogCycles = 3_000_000;

  localparam bit [7:0] OpcBcr = 8'hC7;
  localparam bit [7:0] OpcEcr = 8'hAD;
  localparam bit [7:0] OpcSreset = 8'hF8;
  localparam bit [7:0] OpcNstart = 8'hEE;
  localparam bit [7:0] OpcWrite = 8'hDB;
  localparam bit [7:0] OpcRead = 8'h94;
  localparam bit [7:0] OpcStep = 8'hB3;

  localparam int RegId = 'h000;
  localparam int RegControl = 'h001;
  localparam int RegClear = 'h002;
  localparam int RegSelftest = 'h003;
  localparam int RegStatus = 'h004;
  localparam int RegSelftestResult = 'h005;
  localparam int RegScanStatus = 'h006;
  localparam int RegOrbitLen = 'h010;
  localparam int RegBcOffset = 'h011;
  localparam int RegNibbleSize = 'h012;
  localparam int RegAfterglowK = 'h013;
  localparam int RegStray = 'h014;
  localparam int RegGroupEnable = 'h015;
  localparam int RegRecordSections = 'h016;
  localparam int RegLeScanPorts = 'h017;
  localparam int RegPortDelay0 = 'h018;
  localparam int RegLeWindow0 = 'h01A;
  localparam int RegCoincPair0 = 'h01C;
  localparam int RegOotWindow0 = 'h01E;
  localparam int RegConfigLast = 'h01F;
  localparam int RegChanMask0 = 'h020;
  localparam int RegScanControl = 'h024;
  localparam int RegGroupMask0 = 'h030;
  localparam int RegRfCount0 = 'h040;
  localparam int RegEmCount0 = 'h080;
  localparam int RegCoefH0 = 'h100;
  localparam int RegCoefGain0 = 'h140;
  localparam int RegCoefFill0 = 'h200;
  localparam int IdValue = 32'h554C4D01;

  localparam int RfcCmdOpcode = 0;
  localparam int RfcCmdParity = 1;
  localparam int RfcCmdGuard = 3;
  localparam int RfcReadBusy = 4;
  localparam int RfcWriteRefused = 5;
  localparam int RfcRunRefused = 6;
  localparam int RfcSelftestRefused = 7;
  localparam int RfcCfgVote = 8;
  localparam int RfcCoefVote = 9;
  localparam int RfcBadAddr = 10;
  localparam int RfcStepIgnored = 11;

  localparam int EvNibOpen = 1;
  localparam int EvBcrEarly = 4;
  localparam int EvBcrLate = 5;
  localparam int EvBcrMissing = 6;
  localparam int EvBcrJump = 7;
  localparam int EvStrobe = 8;
  localparam int EvAuxSbe = 21;
  localparam int EvAuxDbe = 22;
  localparam int EvScanOpen = 23;
  localparam int EvStepUncertain = 24;
  localparam int NumEvCodes = 25;

  localparam int StatusIdle = 0;
  localparam int StatusRun = 1;
  localparam int StatusLocked = 2;
  localparam int StatusStBusy = 3;
  localparam int StatusCoefInit = 5;

  localparam int MinOrbit = 80;
  localparam int NumPhases = 12;
  localparam int NibbleSizeMin = 8;
  localparam int NibbleSizeScanMin = 4;
  localparam int NibbleSizeMax = 12;
  localparam int StepFrameBits = 32;
  localparam int IdleGuard = 8;
  localparam int BcrMissingPlan = 1000;
  localparam int RegTemplateSelect0 = 'h025;
  localparam int RegCoefHt0 = 'h280;  // templates 1 to 3, 64 words each
  localparam int CoefWords = 4 * 64 + 16 + FillWords;
  localparam int ClearBound = NumSlots / 32 + 288;

  // CLOCK, RESET AND PINS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bx_strobe = 1'b0;
  logic cmd_in = 1'b0;
  logic [NumPorts-1:0][127:0] port_hits = '0;
  logic [NumPorts-1:0][11:0] port_tag = '0;
  logic [NumPorts-1:0] port_parity = '0;

  logic rdbk_out_a;
  logic rdbk_oe_a;
  logic [31:0] tdata_a;
  logic tvalid_a;
  logic tready_a = 1'b1;
  logic tlast_a;
  logic rdbk_out_b;
  logic rdbk_oe_b;
  logic [31:0] tdata_b;
  logic tvalid_b;
  logic tlast_b;

  always #1.0415 clk = ~clk;

  // DEVICES
  ulm_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bx_strobe    (bx_strobe),
      .chip_id      (5'(ChipA)),
      .cmd_in       (cmd_in),
      .rdbk_out     (rdbk_out_a),
      .rdbk_oe      (rdbk_oe_a),
      .port_hits    (port_hits),
      .port_tag     (port_tag),
      .port_parity  (port_parity),
      .m_axis_tdata (tdata_a),
      .m_axis_tvalid(tvalid_a),
      .m_axis_tready(tready_a),
      .m_axis_tlast (tlast_a)
  );

  // The second chip shares the command line; it is built only for the read-back test
`ifdef TB_CTRL_PEER
  ulm_top dut_peer (
      .clk          (clk),
      .rst_n        (rst_n),
      .bx_strobe    (bx_strobe),
      .chip_id      (5'(ChipB)),
      .cmd_in       (cmd_in),
      .rdbk_out     (rdbk_out_b),
      .rdbk_oe      (rdbk_oe_b),
      .port_hits    (port_hits),
      .port_tag     (port_tag),
      .port_parity  (port_parity),
      .m_axis_tdata (tdata_b),
      .m_axis_tvalid(tvalid_b),
      .m_axis_tready(1'b1),
      .m_axis_tlast (tlast_b)
  );
`else
  assign rdbk_out_b = 1'b0;
  assign rdbk_oe_b = 1'b0;
  assign tdata_b = '0;
  assign tvalid_b = 1'b0;
  assign tlast_b = 1'b0;
`endif

  // ERRORS AND WATCHDOG
  int crossing = 0;               // strobe count, one per bunch crossing
  string test_name = "";
  int errors = 0;
  longint cycle = 0;

  int printed = 0;

  function automatic void fail(string message);
    errors++;
    printed++;
    if (printed <= 200) $error("t=%0t crossing=%0d: %s", $time, crossing, message);
  endfunction

  function automatic void check_value(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WatchdogCycles) begin
      $display("RESULT: FAIL %s (%0d errors)", test_name, errors + 1);
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // STROBE AND COMMAND LINE DRIVER
  int strobe_countdown = 0;
  int strobe_shift = 0;
  bit cmd_queue[$];
  longint bits_queued = 0;
  longint bits_sent = 0;
  int last_bit_crossing = 0;
  event strobe_event;

  bit oe_log_a[int];
  bit out_log_a[int];
  bit oe_log_b[int];
  bit out_log_b[int];

  always @(posedge clk) begin
    if (strobe_countdown == 0) begin
      bx_strobe <= 1'b1;
      strobe_countdown <= 11 + strobe_shift;
      strobe_shift = 0;
      crossing = crossing + 1;
      if (cmd_queue.size() > 0) begin
        cmd_in <= cmd_queue.pop_front();
        bits_sent = bits_sent + 1;
        last_bit_crossing = crossing;
      end else begin
        cmd_in <= 1'b0;
      end
      ->strobe_event;
    end else begin
      bx_strobe <= 1'b0;
      strobe_countdown <= strobe_countdown - 1;
    end

    // read-back value of the current crossing, taken mid-crossing
    if (strobe_countdown == 6) begin
      oe_log_a[crossing] = rdbk_oe_a;
      out_log_a[crossing] = rdbk_out_a;
      oe_log_b[crossing] = rdbk_oe_b;
      out_log_b[crossing] = rdbk_out_b;
    end
  end

  // READ-BACK LINE CHECKS
  bit reset_sampled = 1'b0;
  bit in_reset = 1'b1;
  bit trace = 1'b0;
  logic previous_oe_a = 1'b0;
  logic previous_oe_b = 1'b0;

  always @(posedge clk) begin
    if (trace && (rdbk_oe_a !== previous_oe_a || rdbk_oe_b !== previous_oe_b)) begin
      $display("%0t trace: crossing %0d rdbk_oe A %b B %b", $time, crossing, rdbk_oe_a, rdbk_oe_b);
    end
    previous_oe_a <= rdbk_oe_a;
    previous_oe_b <= rdbk_oe_b;
  end

  logic [5:0] previous_idle = '0;

  always @(posedge clk) begin
    logic [5:0] idle;
    idle = {dut.stat.seq_idle, dut.stat.acc_idle, dut.stat.mu_idle, dut.stat.ag_idle,
            dut.stat.fmt_idle, dut.stat.em_selftest_busy};
    if (trace && idle !== previous_idle) begin
      $display("%0t trace: crossing %0d idle flags seq acc mu ag fmt st_busy = %b", $time, crossing, idle);
    end
    previous_idle <= idle;
  end

  always @(posedge clk) begin
    if (reset_sampled) begin
      if (rdbk_oe_a && rdbk_oe_b) fail("both chips drive the read-back line");
      if (!rdbk_oe_a && rdbk_out_a) fail("chip A rdbk_out high while rdbk_oe low");
      if (!rdbk_oe_b && rdbk_out_b) fail("chip B rdbk_out high while rdbk_oe low");
      if (in_reset && (rdbk_oe_a || rdbk_out_a || tvalid_a || tlast_a)) fail("output high during reset");
    end
    if (!rst_n) reset_sampled <= 1'b1;
    in_reset <= !rst_n;
  end

  assert property (@(posedge clk) disable iff (cycle < 4) !(rdbk_oe_a && rdbk_oe_b))
  else $error("read-back drivers overlap");

  // HELD TAGS
  // A tag is held from its nibble's boundary until the first word of its record. Whether that word
  // came early enough for an orbit start (phase 8 of its crossing) is known only after the
  // crossing's context is out, so the model keeps both outcomes and checks the one taken later.
  bit model_held[4];
  longint record_first[4];        // cycle of the first word of the tag's latest record, -1 none
  longint first_word_cycle = -1;
  bit alt_valid = 1'b0;
  int alt_tag = 0;
  longint verify_cycle = -1;
  longint verify_xing = 0;
  bit verify_acted = 1'b0;
  int verify_tag = 0;
  int held_waits = 0;
  int held_acts = 0;

  // RECORD HEADERS
  localparam int WordNibble = 1;
  localparam int WordValidGroups = 4;
  localparam int WordMap7 = 7;
  localparam int MapAllInvalid = 10;
  localparam int MapStrobe = 11;
  localparam int MapBcrJump = 12;
  localparam int WordAuxCount = 15;
  localparam int WordAuxFirst = 16;
  localparam int HeaderWords = 18;

  localparam int WordFirstOrbit = 2;
  localparam int WordGeometry = 3;
  localparam int WordSkip = 5;
  localparam int WordScan = 17;
  localparam int MapWords = 10;

  int rec_word = 0;
  bit rec_started = 1'b0;
  int unsigned rec_head[HeaderWords];
  int unsigned rec_valid_groups[int];  // by nibble number
  int unsigned rec_map7[int];
  int unsigned rec_first_orbit[int];
  int unsigned rec_skip[int];
  int unsigned rec_aux_count[int];
  int unsigned rec_aux_first[int];
  int unsigned rec_geometry[int];
  int unsigned rec_scan[int];
  logic [MapWords-1:0][31:0] rec_map[int];
  int rec_order[$];               // nibble numbers in the order their records ended

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_word = 0;
      rec_started = 1'b0;
    end else begin
      if (tvalid_a && !rec_started) first_word_cycle = cycle;
      if (tvalid_a) rec_started = 1'b1;
    end
    if (rst_n && tvalid_a && tready_a) begin
      if (rec_word == 1) begin
        record_first[tdata_a[1:0]] = first_word_cycle;
        model_held[tdata_a[1:0]] = 1'b0;
      end
      if (rec_word < HeaderWords) rec_head[rec_word] = tdata_a;
      if (tlast_a) begin
        rec_valid_groups[rec_head[WordNibble]] = rec_head[WordValidGroups];
        rec_map7[rec_head[WordNibble]] = rec_head[WordMap7];
        rec_first_orbit[rec_head[WordNibble]] = rec_head[WordFirstOrbit];
        rec_skip[rec_head[WordNibble]] = rec_head[WordSkip];
        rec_aux_count[rec_head[WordNibble]] = rec_head[WordAuxCount];
        rec_aux_first[rec_head[WordNibble]] = rec_head[WordAuxFirst];
        rec_geometry[rec_head[WordNibble]] = rec_head[WordGeometry];
        rec_scan[rec_head[WordNibble]] = rec_head[WordScan];
        for (int i = 0; i < MapWords; i++) rec_map[rec_head[WordNibble]][i] = rec_head[WordMap7+i];
        rec_order.push_back(int'(rec_head[WordNibble]));
        rec_started = 1'b0;
        if (trace) $display("%0t trace: record of nibble %0d, valid groups 0x%0h, map word 7 0x%0h",
                            $time, rec_head[WordNibble], rec_head[WordValidGroups], rec_head[WordMap7]);
        rec_word = 0;
      end else begin
        rec_word++;
      end
    end
  end

  // SEQUENCER REFERENCE MODEL
  typedef struct {
    int bunch;
    longint orbit;
    int nibble;
    bit run;
    bit restart;
    bit discard;
    int index;
    bit nib_bad;
    int step;                     // scan step number in force
  } seq_state_t;

  typedef struct {
    seq_state_t s;
    bit acted;
    bit nib_open;
    bit soft_pulse;
    bit boundary;                 // a scan step acts at a nibble boundary
  } advance_t;

  typedef struct {
    longint position;   // crossing number of the expected BCR
    bit matched;
    bit run;
    int nibble;
  } expectation_t;

  seq_state_t cur;
  seq_state_t alt_state;
  longint open_orbit[int];        // first orbit of each nibble opened, by nibble number
  int model_crossing = 0;
  bit model_started = 1'b0;
  bit expect_soft_pulse = 1'b0;
  int strobes_since_reset = 0;

  // Register shadow, written under the access rules
  int unsigned shadow[int];
  bit run_enable = 1'b0;
  bit pend_ecr = 1'b0;
  bit pend_nstart = 1'b0;
  bit pend_sreset = 1'b0;

  // Scan steps
  bit pend_step = 1'b0;
  int pend_step_number = 0;
  bit step_uncertain = 1'b0;
  bit nibble_uncertain[int];      // nibbles given EV_STEP_UNCERTAIN
  int unsigned open_scan[int];    // scan word of each nibble opened, by nibble number
  longint step_orbits[$];         // orbit starts where a step acted in a run
  seq_state_t step_accepted_at;   // crossing of the last step accepted

  // Decoder model
  int guard_left = IdleGuard;
  bit previous_sample = 1'b0;
  bit frame_bits[$];
  int frame_length = 0;
  bit [7:0] frame_opcode = 8'h00;
  longint read_busy_until = -1;

  // BCR classification
  expectation_t expectations[$];
  bit anomaly_pending = 1'b0;

  // Expected counters
  int exp_rfc[16];
  int exp_ev[64];

  // BCR source
  bit bcr_source_on = 1'b0;
  int bcr_perm_delta = 0;
  int bcr_plan[longint];          // key nibble * 4096 + orbit index, value delta or missing

  // Strobe fault bookkeeping
  int strobe_bad_nibble = -1000;

  event model_stepped;
  longint xing_total = 0;
  longint strobe_total = 0;

  function automatic int orbit_length();
    int length = shadow[RegOrbitLen] & 32'h1FFF;
    if (length > NumSlots) length = NumSlots;
    if (length < 1) length = 1;
    return length;
  endfunction

  function automatic int expected_bcr_bunch();
    int length = orbit_length();
    return ((shadow[RegBcOffset] & 32'hFFF) + length - 1) % length;
  endfunction

  function automatic int nibble_orbits();
    return 1 << (shadow[RegNibbleSize] & 32'hF);
  endfunction

  function automatic void shadow_reset();
    shadow.delete();
    shadow[RegControl] = 0;
    shadow[RegOrbitLen] = NumSlots;
    shadow[RegBcOffset] = 0;
    shadow[RegNibbleSize] = 8;
    shadow[RegAfterglowK] = 0;
    shadow[RegStray] = 0;
    shadow[RegGroupEnable] = 32'hFFFFFFFF;
    shadow[RegPortDelay0] = 0;
    shadow[RegPortDelay0+1] = 0;
    shadow[RegLeWindow0] = 32'h38383838;
    shadow[RegLeWindow0+1] = 32'h38383838;
    shadow[RegRecordSections] = 0;
    shadow[RegLeScanPorts] = 32'hFF;
    shadow[RegCoincPair0] = 0;
    shadow[RegCoincPair0+1] = 0;
    shadow[RegOotWindow0] = 32'h07070707;
    shadow[RegOotWindow0+1] = 32'h07070707;
    shadow[RegScanControl] = 0;
    for (int i = 0; i < 4; i++) shadow[RegChanMask0+i] = 32'hFFFFFFFF;
    for (int i = 0; i < 16; i++) shadow[RegGroupMask0+i] = (i % 2 == 0) ? 32'h00F0000F : 32'hF0000F00;
  endfunction

  function automatic int unsigned field_mask(int address);
    case (address)
      RegOrbitLen: return 32'h1FFF;
      RegBcOffset: return 32'hFFF;
      RegNibbleSize: return 32'hF;
      RegAfterglowK: return 32'hFF;
      RegStray: return 32'h003F0FFF;
      RegPortDelay0, RegPortDelay0 + 1: return 32'h3F3F3F3F;
      RegLeWindow0, RegLeWindow0 + 1: return 32'h3F3F3F3F;
      RegRecordSections: return 32'h3;
      RegLeScanPorts: return 32'hFF;
      RegCoincPair0, RegCoincPair0 + 1: return 32'h1F1F1F1F;
      RegOotWindow0, RegOotWindow0 + 1: return 32'h3F3F3F3F;
      RegScanControl: return 32'h1;
      default: return 32'hFFFFFFFF;
    endcase
  endfunction

  function automatic bit is_cfg(int address);
    if (address >= RegOrbitLen && address <= RegConfigLast) return 1'b1;
    if (address >= RegChanMask0 && address < RegChanMask0 + 4) return 1'b1;
    if (address == RegScanControl) return 1'b1;
    if (address >= RegGroupMask0 && address < RegGroupMask0 + 16) return 1'b1;
    if (address >= RegCoefH0 && address < RegCoefH0 + 64) return 1'b1;
    if (address >= RegCoefGain0 && address < RegCoefGain0 + 16) return 1'b1;
    if (address >= RegCoefFill0 && address < RegCoefFill0 + FillWords) return 1'b1;
    return is_open(address);
  endfunction

  // The template selection and templates 1 to 3 are written outside idle as well. Their refusal
  // during the afterglow reload is not modelled here, because no test writes them in a correction.
  function automatic bit is_open(int address);
    if (address >= RegTemplateSelect0 && address < RegTemplateSelect0 + 2) return 1'b1;
    return address >= RegCoefHt0 && address < RegCoefHt0 + 3 * 64;
  endfunction

  function automatic bit is_mapped(int address);
    if (address >= RegId && address <= RegScanStatus) return 1'b1;
    if (address >= RegRfCount0 && address < RegRfCount0 + 16) return 1'b1;
    if (address >= RegEmCount0 && address < RegEmCount0 + 64) return 1'b1;
    return is_cfg(address);
  endfunction

  // Processing units are not modelled, so tests write configuration only while running or once
  // STATUS shows idle
  bit aux_busy = 1'b0;  // the auxiliary histogram's idle flag is forced low

  function automatic bit model_idle();
    return !run_enable && !cur.run && !aux_busy;
  endfunction

  function automatic void model_reset();
    cur = '{bunch: 0, orbit: 0, nibble: -1, run: 0, restart: 0, discard: 0, index: 0, nib_bad: 0,
           step: 0};
    shadow_reset();
    run_enable = 1'b0;
    pend_ecr = 1'b0;
    pend_nstart = 1'b0;
    pend_sreset = 1'b0;
    pend_step = 1'b0;
    pend_step_number = 0;
    step_uncertain = 1'b0;
    nibble_uncertain.delete();
    open_scan.delete();
    step_orbits.delete();
    guard_left = IdleGuard;
    previous_sample = 1'b0;
    frame_bits.delete();
    frame_length = 0;
    read_busy_until = -1;
    expectations.delete();
    anomaly_pending = 1'b0;
    expect_soft_pulse = 1'b0;
    model_started = 1'b0;
    foreach (model_held[i]) model_held[i] = 1'b0;
    foreach (record_first[i]) record_first[i] = -1;
    alt_valid = 1'b0;
    verify_cycle = -1;
    foreach (exp_rfc[i]) exp_rfc[i] = 0;
    foreach (exp_ev[i]) exp_ev[i] = 0;
  endfunction

  // Orbit start bookkeeping for a crossing whose bunch becomes next_bunch. An orbit start made by
  // a jump in a run neither ends the nibble nor lets a command act.
  function automatic advance_t advance(seq_state_t s, int next_bunch, bit jumped = 1'b0,
                                       bit held = 1'b0);
    advance_t a;
    a.s = s;
    a.acted = 1'b0;
    a.nib_open = 1'b0;
    a.soft_pulse = 1'b0;
    a.boundary = 1'b0;
    a.s.bunch = next_bunch;
    if (next_bunch != 0) return a;

    a.s.orbit = s.orbit + 1;
    a.s.index = s.index + 1;
    a.s.restart = 1'b0;
    a.s.discard = 1'b0;
    if (jumped && s.run) return a;

    // A pending step takes the boundary with every other pending command
    if (s.run && a.s.index >= nibble_orbits()) begin
      if (!pend_step) begin
        a.s.nibble = s.nibble + 1;
        a.s.index = 0;
        a.s.restart = 1'b1;
        a.s.nib_bad = 1'b0;
        a.nib_open = 1'b1;
        return a;
      end
      a.boundary = 1'b1;
    end
    if (held && !a.boundary && run_enable && !pend_sreset && (!s.run || pend_nstart || pend_step)) begin
      return a;
    end

    a.acted = 1'b1;
    if (pend_ecr) a.s.orbit = 0;
    if (pend_sreset) a.soft_pulse = 1'b1;
    if (pend_step) a.s.step = pend_step_number;
    else if (pend_sreset || (!s.run && run_enable)) a.s.step = 0;
    if (s.run && !run_enable) begin
      a.s.run = 1'b0;
    end else if ((!s.run && run_enable) || (s.run && (pend_nstart || pend_sreset || pend_step))) begin
      a.s.run = 1'b1;
      a.s.nibble = s.nibble + 1;
      a.s.index = 0;
      a.s.restart = 1'b1;
      a.s.discard = 1'b1;
      a.s.nib_bad = 1'b0;
      a.nib_open = 1'b1;
    end
    return a;
  endfunction

  function automatic void model_write(int chip, int address, int unsigned data);
    if (chip != ChipA) return;
    if (!is_mapped(address) || address == RegId || address == RegStatus ||
        address == RegSelftestResult || address == RegScanStatus ||
        (address >= RegRfCount0 && address < RegEmCount0 + 64)) begin
      exp_rfc[RfcBadAddr]++;
      return;
    end
    if (address == RegControl) begin
      if (data[0]) begin
        int length = shadow[RegOrbitLen] & 32'h1FFF;
        if (length < MinOrbit || length > NumSlots) begin
          exp_rfc[RfcRunRefused]++;
          run_enable = 1'b0;
        end else begin
          run_enable = 1'b1;
        end
      end else begin
        run_enable = 1'b0;
      end
      shadow[RegControl] = run_enable;
      return;
    end
    if (address == RegClear) begin
      if (data[0]) begin
        foreach (exp_rfc[i]) exp_rfc[i] = 0;
        foreach (exp_ev[i]) exp_ev[i] = 0;
      end
      return;
    end
    if (address == RegSelftest) begin
      if (data[0] && !model_idle()) exp_rfc[RfcSelftestRefused]++;
      return;
    end
    if (is_cfg(address)) begin
      bit legal = 1'b1;
      if (address == RegNibbleSize) begin
        legal = data[3:0] >= NibbleSizeScanMin && data[3:0] <= NibbleSizeMax &&
                (data[3:0] >= NibbleSizeMin || scan_on());
      end
      if (address == RegScanControl) legal = data[0] || shadow[RegNibbleSize] >= NibbleSizeMin;
      if (address == RegAfterglowK) legal = (data[7:0] <= 128);
      if ((model_idle() || is_open(address)) && legal) shadow[address] = data & field_mask(address);
      else exp_rfc[RfcWriteRefused]++;
      if (!scan_on()) begin
        step_uncertain = 1'b0;
        pend_step = 1'b0;
      end
    end
  endfunction

  function automatic bit scan_on();
    return shadow[RegScanControl][0];
  endfunction

  // Any flushed frame may have been a step
  function automatic void note_flush();
    if (!scan_on()) return;
    step_uncertain = 1'b1;
    if (cur.run) begin
      exp_ev[EvStepUncertain]++;
      nibble_uncertain[cur.nibble] = 1'b1;
      $display("%0t model: frame flushed at crossing %0d in nibble %0d", $time, model_crossing,
               cur.nibble);
    end
  endfunction

  // Decoder model, one sample per crossing, giving the opcode of a frame completed in it
  function automatic int decode_bit(bit sample, output int chip, output int address,
                                    output int unsigned data);
    int result = -1;
    chip = -1;
    address = -1;
    data = 0;

    if (guard_left > 0) begin
      if (sample) begin
        if (!previous_sample) exp_rfc[RfcCmdGuard]++;
        guard_left = IdleGuard;
      end else begin
        guard_left--;
      end
      previous_sample = sample;
      return -1;
    end
    previous_sample = sample;

    if (frame_bits.size() == 0 && !sample) return -1;
    frame_bits.push_back(sample);

    if (frame_bits.size() == 8) begin
      bit [7:0] opcode;
      for (int i = 0; i < 8; i++) opcode[7-i] = frame_bits[i];
      frame_opcode = opcode;
      case (opcode)
        OpcBcr, OpcEcr, OpcSreset, OpcNstart: begin
          frame_bits.delete();
          return int'(opcode);
        end
        OpcWrite: frame_length = 64;
        OpcRead: frame_length = 32;
        OpcStep: frame_length = StepFrameBits;
        default: begin
          exp_rfc[RfcCmdOpcode]++;
          frame_bits.delete();
          guard_left = IdleGuard;
          note_flush();
          return -1;
        end
      endcase
      return -1;
    end

    if (frame_bits.size() > 8) begin
      int position = frame_bits.size() - 1;
      bit bad = 1'b0;
      if ((position - 8) % 8 == 0 && !sample) bad = 1'b1;
      if (frame_length == 64 && position == 63 && sample) bad = 1'b1;
      if (frame_opcode == OpcRead && position >= 27 && sample) bad = 1'b1;
      if (frame_opcode == OpcStep && position >= 28 && sample) bad = 1'b1;
      if (bad) begin
        exp_rfc[RfcCmdParity]++;
        frame_bits.delete();
        guard_left = IdleGuard;
        note_flush();
        return -1;
      end
      if (frame_bits.size() == frame_length) begin
        bit payload[$];
        bit parity = 1'b0;
        bit [7:0] opcode;
        for (int i = 0; i < 8; i++) opcode[7-i] = frame_bits[i];
        for (int i = 8; i < frame_length; i++) if ((i - 8) % 8 != 0) payload.push_back(frame_bits[i]);
        chip = 0;
        address = 0;
        if (opcode == OpcStep) begin
          for (int i = 0; i < 16; i++) data = (data << 1) | payload[i];
          for (int i = 0; i < 17; i++) parity ^= payload[i];
        end else begin
          for (int i = 0; i < 5; i++) chip = (chip << 1) | payload[i];
          for (int i = 5; i < 15; i++) address = (address << 1) | payload[i];
          for (int i = 0; i < 15; i++) parity ^= payload[i];
        end
        if (opcode == OpcWrite) begin
          for (int i = 15; i < 47; i++) data = (data << 1) | payload[i];
          for (int i = 15; i < 48; i++) parity ^= payload[i];
        end else if (opcode == OpcRead) begin
          parity ^= payload[15];
        end
        frame_bits.delete();
        if (parity) begin
          exp_rfc[RfcCmdParity]++;
          guard_left = IdleGuard;
          note_flush();
          return -1;
        end
        result = int'(opcode);
      end
    end
    return result;
  endfunction

  // One crossing of the model, giving the context expected for it
  function automatic seq_state_t model_step(bit sample, output bit jump_here);
    seq_state_t seen = cur;
    int chip;
    int address;
    int unsigned data;
    int opcode;
    int length = orbit_length();
    int expected_bunch = expected_bcr_bunch();
    bit bcr_here = 1'b0;
    bit adopt = 1'b0;
    int next_bunch;
    advance_t flywheel;
    advance_t next;
    seq_state_t step_base;
    int step_bunch;
    bit step_jumped;

    jump_here = 1'b0;
    opcode = decode_bit(sample, chip, address, data);
    case (opcode)
      OpcBcr: bcr_here = 1'b1;
      OpcEcr: pend_ecr = 1'b1;
      OpcSreset: pend_sreset = 1'b1;
      OpcNstart: pend_nstart = 1'b1;
      OpcWrite: model_write(chip, address, data);
      OpcStep: begin
        if (scan_on()) begin
          pend_step = 1'b1;
          pend_step_number = int'(data);
          step_uncertain = 1'b0;
          step_accepted_at = cur;
          $display("%0t model: step %0d accepted at crossing %0d (nibble %0d orbit index %0d bunch %0d)",
                   $time, data, model_crossing, cur.nibble, cur.index, cur.bunch);
        end else begin
          exp_rfc[RfcStepIgnored]++;
        end
      end
      OpcRead: begin
        if (model_crossing + 3 <= read_busy_until) exp_rfc[RfcReadBusy]++;
        else read_busy_until = model_crossing + 38;
      end
      default: ;
    endcase

    // expected BCR position
    if (cur.bunch == expected_bunch) begin
      bit matched = 1'b0;
      foreach (expectations[i]) begin
        if (expectations[i].position == model_crossing) matched = 1'b1;
      end
      if (!matched) begin
        expectations.push_back('{position: model_crossing, matched: 1'b0, run: cur.run,
                                 nibble: cur.nibble});
      end
    end

    // classification
    if (bcr_here) begin
      int distance = (cur.bunch - expected_bunch + length) % length;
      if (distance > length / 2) distance -= length;
      if (distance < 0) begin
        expectations.push_back('{position: model_crossing - distance, matched: 1'b1,
                                 run: cur.run, nibble: cur.nibble});
        if (cur.run) exp_ev[EvBcrEarly]++;
      end else begin
        foreach (expectations[i]) begin
          if (expectations[i].position == model_crossing - distance) expectations[i].matched = 1'b1;
        end
        if (distance > 0 && cur.run) exp_ev[EvBcrLate]++;
      end
      if (distance != 0) begin
        if (anomaly_pending) adopt = 1'b1;
        else anomaly_pending = 1'b1;
      end else begin
        anomaly_pending = 1'b0;
      end
      if (distance != 0 || cur.run) begin
        $display("%0t model: BCR at crossing %0d bunch %0d orbit index %0d nibble %0d, d = %0d",
                 $time, model_crossing, cur.bunch, cur.index, cur.nibble, distance);
      end
    end

    // missing BCR when the window closes
    for (int i = expectations.size() - 1; i >= 0; i--) begin
      if (expectations[i].position + length / 2 <= model_crossing) begin
        if (!expectations[i].matched) begin
          if (expectations[i].run) exp_ev[EvBcrMissing]++;
          anomaly_pending = 1'b1;
          if (expectations[i].run) $display("%0t model: BCR missing at crossing %0d nibble %0d", $time,
                   expectations[i].position, expectations[i].nibble);
        end
        expectations.delete(i);
      end
    end

    // next bunch, with adoption unless it lands in a restart orbit; a length written in this
    // crossing already sets the wrap
    length = orbit_length();
    next_bunch = (cur.bunch >= length - 1) ? 0 : cur.bunch + 1;
    flywheel = advance(cur, next_bunch);
    next = flywheel;
    step_base = cur;
    step_bunch = next_bunch;
    step_jumped = 1'b0;
    if (adopt) begin
      if (flywheel.s.restart && flywheel.s.run) begin
        $display("%0t model: adoption deferred, crossing %0d in a restart orbit", $time,
                 model_crossing + 1);
      end else begin
        seq_state_t marked = cur;
        anomaly_pending = 1'b0;
        if (cur.run) begin
          exp_ev[EvBcrJump]++;
          marked.nib_bad = 1'b1;
        end
        jump_here = 1'b1;
        next = advance(marked, (shadow[RegBcOffset] & 32'hFFF) % length, 1'b1);
        step_base = marked;
        step_bunch = (shadow[RegBcOffset] & 32'hFFF) % length;
        step_jumped = 1'b1;
        expectations.delete();
        $display("%0t model: jump at crossing %0d, bunch %0d -> %0d", $time, model_crossing,
                 cur.bunch, next.s.bunch);
      end
    end

    // A command opening of a held tag is decided by the design in phase 8 of the next crossing.
    if (next.acted && next.nib_open && !next.boundary && !pend_sreset &&
        model_held[next.s.nibble & 3]) begin
      alt_state = advance(step_base, step_bunch, step_jumped, 1'b1).s;
      alt_tag = next.s.nibble & 3;
      alt_valid = 1'b1;
    end
    // A boundary that reopens a held tag carries the held map's step-uncertain bit into the new nibble
    if (next.nib_open && (next.boundary || !next.acted) && !next.soft_pulse &&
        model_held[next.s.nibble & 3] && nibble_uncertain.exists(next.s.nibble - 4)) begin
      nibble_uncertain[next.s.nibble] = 1'b1;
    end
    if (next.nib_open && !next.s.discard) begin
      model_held[cur.nibble & 3] = 1'b1;
      record_first[cur.nibble & 3] = -1;
    end
    if (next.soft_pulse) begin
      foreach (model_held[i]) model_held[i] = 1'b0;
    end

    if (next.acted && !alt_valid) begin
      if (pend_step && cur.run) step_orbits.push_back(next.s.orbit);
      if (pend_step && !next.s.run) begin
        exp_rfc[RfcStepIgnored]++;
        $display("%0t model: step %0d acts outside a run at crossing %0d", $time, pend_step_number,
                 model_crossing + 1);
      end
      pend_ecr = 1'b0;
      pend_nstart = 1'b0;
      pend_sreset = 1'b0;
      pend_step = 1'b0;
    end
    if (next.nib_open) begin
      open_orbit[next.s.nibble] = next.s.orbit;
      open_scan[next.s.nibble] = scan_on() ? {1'b1, step_uncertain, 14'd0, 16'(next.s.step)} : 0;
    end
    if (next.nib_open && !alt_valid) begin
      exp_ev[EvNibOpen]++;
      if (scan_on()) exp_ev[EvScanOpen]++;
      $display("%0t model: nibble %0d opens at crossing %0d (orbit %0d, discard %0d, scan word 0x%08h)",
               $time, next.s.nibble, model_crossing + 1, next.s.orbit, next.s.discard,
               open_scan[next.s.nibble]);
    end
    expect_soft_pulse = next.soft_pulse;
    cur = next.s;
    model_crossing++;
    return seen;
  endfunction

  // BCR source, on time unless a plan entry or a permanent shift says otherwise
  function automatic void bcr_source(bit jumped);
    int length = orbit_length();
    int delta = bcr_perm_delta;
    longint key = longint'(cur.nibble) * 4096 + cur.index;
    int push_bunch;
    if (jumped) bcr_perm_delta = 0;
    if (!bcr_source_on) return;
    if (bcr_plan.exists(key)) delta = bcr_plan[key];
    if (delta == BcrMissingPlan) return;
    push_bunch = (expected_bcr_bunch() - 7 + delta + 2 * length) % length;
    if (cur.bunch != push_bunch) return;
    if (cmd_queue.size() != 0) begin
      fail("testbench: BCR slot taken by another frame");
      return;
    end
    for (int i = 7; i >= 0; i--) cmd_queue.push_back(OpcBcr[i]);
    bits_queued += 8;
  endfunction

  // The design's choice at a held tag is taken from the context, and its timing is checked against
  // the record's first word once phase 8 has passed.
  function automatic void resolve_held_wait();
    bit acted;
    if (!alt_valid) return;
    alt_valid = 1'b0;
    acted = dut.ctx_bus.ctx.restart && dut.ctx_bus.ctx.discard;
    if (!acted) begin
      open_orbit.delete(cur.nibble);
      open_scan.delete(cur.nibble);
    end
    if (acted) begin
      held_acts++;
      if (pend_step) step_orbits.push_back(cur.orbit);
      pend_ecr = 1'b0;
      pend_nstart = 1'b0;
      pend_sreset = 1'b0;
      pend_step = 1'b0;
      exp_ev[EvNibOpen]++;
      if (scan_on()) exp_ev[EvScanOpen]++;
      $display("%0t model: nibble %0d opens at crossing %0d after its tag %0d was released", $time,
               cur.nibble, model_crossing, alt_tag);
    end else begin
      held_waits++;
      cur = alt_state;
      $display("%0t model: orbit-start commands wait at crossing %0d, tag %0d held", $time,
               model_crossing, alt_tag);
    end
    verify_cycle = cycle + 10;
    verify_xing = cycle;
    verify_acted = acted;
    verify_tag = alt_tag;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cycle == verify_cycle) begin
      bit released;
      released = (record_first[verify_tag] >= 0) && (record_first[verify_tag] <= verify_xing + 8);
      if (released != verify_acted) begin
        fail($sformatf("tag %0d: commands %s at the crossing of cycle %0d, record's first word at %0d",
                       verify_tag, verify_acted ? "acted" : "waited", verify_xing,
                       record_first[verify_tag]));
      end
    end
  end

  // CONTEXT CHECK AT EVERY CROSSING
  bit checking = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      strobes_since_reset = 0;
    end else begin
      if (bx_strobe) begin
        strobes_since_reset++;
        strobe_total++;
      end
      if (dut.ctx_bus.xing) begin
        seq_state_t expected;
        bit jump_here;
        xing_total++;
        if (!model_started) begin
          model_started = 1'b1;
          if (strobes_since_reset != 2 || !bx_strobe) begin
            fail($sformatf("first crossing after reset at strobe %0d, expected the second",
                           strobes_since_reset));
          end
        end
        resolve_held_wait();
        expected = model_step(cmd_in, jump_here);
        if (checking) compare_context(expected, jump_here);
        bcr_source(jump_here);
        for (int p = 0; p < NumPorts; p++) begin
          port_tag[p] <= 12'(cur.bunch);
          port_parity[p] <= ^12'(cur.bunch);
        end
        ->model_stepped;
      end
    end
  end

  int context_errors = 0;
  bit previous_soft_pulse = 1'b0;
  int tag_offset = 0;             // taken from the design after one reported tag mismatch

  // After a reported mismatch the model follows the design's count, so later checks stay useful
  function automatic void resync_counters();
    int length = orbit_length();
    int seen_bunch = int'(dut.ctx_bus.ctx.bunch);
    cur.bunch = (seen_bunch >= length - 1) ? 0 : seen_bunch + 1;
    cur.orbit = longint'(dut.ctx_bus.ctx.orbit) + ((cur.bunch == 0) ? 1 : 0);
  endfunction

  function automatic void compare_context(seq_state_t expected, bit jump_here);
    string seen;
    bit bad = 1'b0;
    int orbit_width = $bits(dut.ctx_bus.ctx.orbit);
    longint orbit_mask = (longint'(1) << orbit_width) - 1;
    if (int'(dut.ctx_bus.ctx.bunch) != expected.bunch) bad = 1'b1;
    if ((longint'(dut.ctx_bus.ctx.orbit) & orbit_mask) != (expected.orbit & orbit_mask)) bad = 1'b1;
    if (dut.ctx_bus.ctx.run != expected.run) bad = 1'b1;
    if (expected.run) begin
      if (int'(dut.ctx_bus.ctx.tag) != ((expected.nibble + tag_offset) & 3)) begin
        fail($sformatf("context: nibble %0d has tag %0d, expected %0d; later tags are checked with this offset",
                       expected.nibble, dut.ctx_bus.ctx.tag, (expected.nibble + tag_offset) & 3));
        tag_offset = (int'(dut.ctx_bus.ctx.tag) - expected.nibble) & 3;
      end
      if (dut.ctx_bus.ctx.restart != expected.restart) bad = 1'b1;
      if (dut.ctx_bus.ctx.discard != expected.discard) bad = 1'b1;
      if (expected.nibble == strobe_bad_nibble) begin
        // a strobe mismatch may set nib_bad at any crossing of the struck nibble
      end else if (!jump_here && dut.ctx_bus.ctx.nib_bad != expected.nib_bad) begin
        bad = 1'b1;
      end
    end
    if (dut.ctx_bus.soft_reset != previous_soft_pulse) bad = 1'b1;
    previous_soft_pulse = expect_soft_pulse;
    if (bad) begin
      context_errors++;
      resync_counters();
      if (context_errors > 12) begin
        errors++;
        return;
      end
      seen = $sformatf("bunch %0d orbit %0d tag %0d restart %0d discard %0d run %0d nib_bad %0d soft %0d",
                       dut.ctx_bus.ctx.bunch, dut.ctx_bus.ctx.orbit, dut.ctx_bus.ctx.tag,
                       dut.ctx_bus.ctx.restart, dut.ctx_bus.ctx.discard, dut.ctx_bus.ctx.run,
                       dut.ctx_bus.ctx.nib_bad, dut.ctx_bus.soft_reset);
      fail($sformatf("context: expected bunch %0d orbit %0d tag %0d restart %0d discard %0d run %0d nib_bad %0d soft %0d, seen %s",
                     expected.bunch, expected.orbit & orbit_mask, (expected.nibble + tag_offset) & 3,
                     expected.restart, expected.discard, expected.run, expected.nib_bad,
                     previous_soft_pulse, seen));
    end
  endfunction

  // COMMAND FRAMES
  function automatic void frame_fast(bit [7:0] opcode, ref bit bits[$]);
    for (int i = 7; i >= 0; i--) bits.push_back(opcode[i]);
  endfunction

  function automatic void frame_groups(bit payload[$], ref bit bits[$]);
    for (int i = 0; i < payload.size(); i++) begin
      if (i % 7 == 0) bits.push_back(1'b1);
      bits.push_back(payload[i]);
    end
  endfunction

  function automatic void frame_write(int chip, int address, int unsigned data, ref bit bits[$]);
    bit payload[$];
    bit parity = 1'b0;
    for (int i = 4; i >= 0; i--) payload.push_back(chip[i]);
    for (int i = 9; i >= 0; i--) payload.push_back(address[i]);
    for (int i = 31; i >= 0; i--) payload.push_back(data[i]);
    foreach (payload[i]) parity ^= payload[i];
    payload.push_back(parity);
    payload.push_back(1'b0);
    frame_fast(OpcWrite, bits);
    frame_groups(payload, bits);
  endfunction

  function automatic void frame_read(int chip, int address, ref bit bits[$]);
    bit payload[$];
    bit parity = 1'b0;
    for (int i = 4; i >= 0; i--) payload.push_back(chip[i]);
    for (int i = 9; i >= 0; i--) payload.push_back(address[i]);
    foreach (payload[i]) parity ^= payload[i];
    payload.push_back(parity);
    for (int i = 0; i < 5; i++) payload.push_back(1'b0);
    frame_fast(OpcRead, bits);
    frame_groups(payload, bits);
  endfunction

  // Frames go out at a crossing boundary of the model, clear of the BCR slot
  function automatic bit frame_fits(int frame_bits_count);
    int length = orbit_length();
    int start;
    int distance;
    if (cmd_queue.size() != 0) return 1'b0;
    if (!bcr_source_on) return 1'b1;
    start = (expected_bcr_bunch() - 7 + length) % length;
    distance = (start - cur.bunch + length) % length;
    return distance >= frame_bits_count + 6;
  endfunction

  task automatic send_bits(bit bits[$], output int last_crossing);
    /*verilator no_inline_task*/
    longint target;
    do @(model_stepped); while (!frame_fits(bits.size()));
    foreach (bits[i]) cmd_queue.push_back(bits[i]);
    bits_queued += bits.size();
    target = bits_queued;
    wait (bits_sent >= target);
    last_crossing = last_bit_crossing;
  endtask

  // Push at once, for the first crossings after a reset when the model is not stepping
  task automatic send_bits_now(bit bits[$]);
    /*verilator no_inline_task*/
    foreach (bits[i]) cmd_queue.push_back(bits[i]);
    bits_queued += bits.size();
  endtask

  task automatic wait_crossings(int count);
    /*verilator no_inline_task*/
    repeat (count) @(strobe_event);
  endtask

  task automatic wait_model(int bunch, int index = -1);
    /*verilator no_inline_task*/
    do @(model_stepped); while (!(cur.bunch == bunch && (index < 0 || cur.index == index)));
  endtask

  // REGISTER ACCESS
  task automatic reg_write(int address, int unsigned data, int chip = ChipA);
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    frame_write(chip, address, data, bits);
    send_bits(bits, last);
    wait_crossings(2);
  endtask

  // Read-back of crossings E+1 .. E+38 on both chips
  function automatic bit check_readback(int chip, int last, output int unsigned data);
    bit ok = 1'b1;
    data = 0;
    for (int x = last + 1; x <= last + 38; x++) begin
      bit drive = (x >= last + 3 && x <= last + 37);
      bit oe_mine = (chip == ChipA) ? oe_log_a[x] : oe_log_b[x];
      bit out_mine = (chip == ChipA) ? out_log_a[x] : out_log_b[x];
      bit oe_other = (chip == ChipA) ? oe_log_b[x] : oe_log_a[x];
      // E+1 and E+2 may still carry an earlier read-back of this chip
      if (oe_mine != drive && x >= last + 3) begin
        fail($sformatf("read-back chip %0d crossing E+%0d: rdbk_oe %0d, expected %0d", chip,
                       x - last, oe_mine, drive));
        ok = 1'b0;
      end
      if (oe_other && drive) begin
        fail($sformatf("read-back chip %0d crossing E+%0d: the other chip drives", chip, x - last));
        ok = 1'b0;
      end
      if (x >= last + 3 && x <= last + 5) begin
        bit preamble = (x != last + 4);
        if (out_mine != preamble) begin
          fail($sformatf("read-back preamble bit at E+%0d is %0d", x - last, out_mine));
          ok = 1'b0;
        end
      end else if (x >= last + 6 && x <= last + 37) begin
        data = {data[30:0], out_mine};
      end
    end
    return ok;
  endfunction

  function automatic void check_no_readback(int first, int final_crossing, string why);
    for (int x = first; x <= final_crossing; x++) begin
      if (oe_log_a[x] || oe_log_b[x]) begin
        fail($sformatf("%s: rdbk_oe high in crossing %0d (A %0d, B %0d)", why, x, oe_log_a[x],
                       oe_log_b[x]));
        return;
      end
    end
  endfunction

  int last_read_crossing = -100;

  task automatic reg_read(int address, output int unsigned data, input int chip = ChipA);
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    frame_read(chip, address, bits);
    while (crossing + 1 + bits.size() + 8 < last_read_crossing + 36) @(strobe_event);
    send_bits(bits, last);
    last_read_crossing = last;
    while (crossing < last + 40) @(strobe_event);
    void'(check_readback(chip, last, data));
  endtask

  task automatic read_expect(int address, int unsigned expected, string what, int chip = ChipA);
    /*verilator no_inline_task*/
    int unsigned data;
    reg_read(address, data, chip);
    check_value($sformatf("%s (0x%03h, chip %0d)", what, address, chip), data, expected);
  endtask

  task automatic read_shadow(int address);
    /*verilator no_inline_task*/
    read_expect(address, shadow.exists(address) ? shadow[address] : 0, "register");
  endtask

  task automatic check_rf_counter(int index, int expected, int chip = ChipA);
    /*verilator no_inline_task*/
    read_expect(RegRfCount0 + index, expected, $sformatf("RF counter %0d", index), chip);
  endtask

  task automatic check_em_counter(int code, int expected);
    /*verilator no_inline_task*/
    read_expect(RegEmCount0 + code, expected, $sformatf("EM counter %0d", code));
  endtask

  task automatic read_status(output int unsigned status);
    /*verilator no_inline_task*/
    reg_read(RegStatus, status);
  endtask

  task automatic wait_idle(int tries = 40);
    /*verilator no_inline_task*/
    int unsigned status = 0;
    for (int i = 0; i < tries; i++) begin
      read_status(status);
      if (status[StatusIdle]) return;
      wait_crossings(200);
    end
    fail($sformatf("block not idle, STATUS 0x%0h (seq_idle %b acc_idle %b mu_idle %b ag_idle %b fmt_idle %b st_busy %b)",
                   status, dut.stat.seq_idle, dut.stat.acc_idle, dut.stat.mu_idle, dut.stat.ag_idle,
                   dut.stat.fmt_idle, dut.stat.em_selftest_busy));
  endtask

  // BRING-UP
  // Reset is released mid-crossing, away from a strobe
  task automatic hardware_reset(int low_cycles = 4);
    /*verilator no_inline_task*/
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (low_cycles) @(posedge clk);
    while (strobe_countdown != 6) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic finish_test();
    /*verilator no_inline_task*/
    if (context_errors > 0) $display("tb_ctrl: %0d context mismatches", context_errors);
    if (errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s (%0d errors)", test_name, errors);
      $fatal(1, "test failed");
    end
  endtask

  task automatic start_up();
    /*verilator no_inline_task*/
    model_reset();
    repeat (30) @(posedge clk);
    while (strobe_countdown != 6) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < 40 && !model_started; i++) @(strobe_event);
    if (!model_started) begin
      fail("no crossing after reset");
      finish_test();
    end
    wait_crossings(IdleGuard + 2);
    if ($isunknown({dut.stat.seq_idle, dut.stat.acc_idle, dut.stat.mu_idle, dut.stat.ag_idle,
                    dut.stat.fmt_idle, dut.stat.em_selftest_busy})) begin
      fail($sformatf("idle flags unknown after reset: seq %b acc %b mu %b ag %b fmt %b st_busy %b",
                     dut.stat.seq_idle, dut.stat.acc_idle, dut.stat.mu_idle, dut.stat.ag_idle,
                     dut.stat.fmt_idle, dut.stat.em_selftest_busy));
    end
  endtask

  // Unit gains and every bunch filled
  task automatic write_coefficients();
    /*verilator no_inline_task*/
    for (int i = 0; i < 64; i++) reg_write(RegCoefH0 + i, 0);
    for (int i = 0; i < 16; i++) reg_write(RegCoefGain0 + i, 32'h4000_4000);
    for (int i = 0; i < FillWords; i++) reg_write(RegCoefFill0 + i, 32'hFFFF_FFFF);
  endtask

  // With +SCAN_NIBBLE=n a row whose case does not depend on the nibble size runs in scan mode at n
  int scan_nibble = 0;

  task automatic configure_run(int length, int size, int offset);
    /*verilator no_inline_task*/
    write_coefficients();
    reg_write(RegOrbitLen, length);
    if (scan_nibble != 0) begin
      reg_write(RegScanControl, 1);
      size = scan_nibble;
    end
    reg_write(RegNibbleSize, size);
    reg_write(RegBcOffset, offset);
  endtask

  // Counters are cleared once the run is on and its first nibble is counted, so events raised
  // before it do not count here
  task automatic start_run();
    /*verilator no_inline_task*/
    reg_write(RegControl, 1);
    do @(model_stepped); while (!cur.run);
    wait_crossings(orbit_length() + 8);
    check_em_counter(EvNibOpen, 1);
    reg_write(RegClear, 1);
    check_em_counter(EvNibOpen, 0);
  endtask

  // TESTS
  task automatic test_reg_map_reset_rw();
    /*verilator no_inline_task*/
    int unsigned status;
    int unmapped[$] = '{'h007, 'h00A, 'h00F, 'h027, 'h028, 'h02F, 'h050, 'h07F, 'h0C0, 'h0FF,
                        'h150, 'h1FF, 'h200 + FillWords, 'h340, 'h3FF};
    int readonly[$] = '{RegId, RegStatus, RegSelftestResult, RegScanStatus, RegRfCount0, RegEmCount0,
                        'h3FE};

    // reset values
    read_expect(RegId, IdValue, "ID");
    read_expect(RegControl, 0, "CONTROL");
    read_expect(RegClear, 0, "CLEAR");
    read_expect(RegSelftest, 0, "SELFTEST");
    read_status(status);
    check_value("STATUS after reset", status, 32'h5);
    read_expect(RegSelftestResult, 0, "SELFTEST_RESULT");
    for (int a = RegOrbitLen; a <= RegConfigLast; a++) read_shadow(a);
    for (int a = RegChanMask0; a < RegChanMask0 + 4; a++) read_shadow(a);
    for (int a = RegGroupMask0; a < RegGroupMask0 + 16; a++) read_shadow(a);
    for (int a = RegTemplateSelect0; a < RegTemplateSelect0 + 2; a++) read_shadow(a);
    for (int i = 0; i < 64; i++) read_shadow(RegCoefH0 + i);
    for (int i = 0; i < 16; i++) read_shadow(RegCoefGain0 + i);
    for (int i = 0; i < FillWords; i++) read_shadow(RegCoefFill0 + i);
    for (int i = 0; i < 3 * 64; i++) read_shadow(RegCoefHt0 + i);
    for (int i = 0; i < 16; i++) check_rf_counter(i, 0);
    for (int i = 0; i < 64; i++) check_em_counter(i, 0);

    // configuration registers while idle
    for (int a = RegOrbitLen; a <= RegConfigLast; a++) begin
      int unsigned reset_value;
      reset_value = shadow[a];
      reg_write(a, 32'hFFFFFFFF);
      read_shadow(a);
      reg_write(a, 32'h5A5A5A5A ^ a);
      read_shadow(a);
      reg_write(a, reset_value);
    end
    for (int a = RegChanMask0; a < RegChanMask0 + 4; a++) begin
      reg_write(a, 32'h1234_0000 + a);
      read_shadow(a);
    end
    for (int a = RegGroupMask0; a < RegGroupMask0 + 16; a++) begin
      reg_write(a, 32'h8000_0001 << (a % 8) | a);
      read_shadow(a);
    end
    for (int a = RegTemplateSelect0; a < RegTemplateSelect0 + 2; a++) begin
      reg_write(a, 32'hE4E4_1B1B ^ a);
      read_shadow(a);
      reg_write(a, 0);
      read_shadow(a);
    end

    // coefficient store
    for (int i = 0; i < 64; i++) reg_write(RegCoefH0 + i, 32'hA000_0000 + i * 32'h0101_0303);
    for (int i = 0; i < 16; i++) reg_write(RegCoefGain0 + i, 32'h4000_4000 ^ (i * 32'h0011_0077));
    for (int i = 0; i < FillWords; i++) reg_write(RegCoefFill0 + i, ~(32'h1 << i));
    for (int i = 0; i < 3 * 64; i++) reg_write(RegCoefHt0 + i, 32'h0F00_0000 + i * 32'h0001_0205);
    for (int i = 0; i < 64; i++) read_shadow(RegCoefH0 + i);
    for (int i = 0; i < 16; i++) read_shadow(RegCoefGain0 + i);
    for (int i = 0; i < FillWords; i++) read_shadow(RegCoefFill0 + i);
    for (int i = 0; i < 3 * 64; i++) read_shadow(RegCoefHt0 + i);
    check_rf_counter(RfcBadAddr, 0);

    check_rf_counter(RfcWriteRefused, exp_rfc[RfcWriteRefused]);
    check_value("model refused writes of illegal NIBBLE_SIZE and AFTERGLOW_K", exp_rfc[RfcWriteRefused], 2);

    // unmapped and read-only addresses
    foreach (unmapped[i]) read_expect(unmapped[i], 0, "unmapped address");
    foreach (readonly[i]) reg_write(readonly[i], 32'hFFFF_FFFF);
    read_expect(RegId, IdValue, "ID after write");
    check_rf_counter(RfcBadAddr, unmapped.size() + readonly.size());
    check_value("model BAD_ADDR count", exp_rfc[RfcBadAddr], readonly.size());

    // counter clear
    reg_write(RegClear, 1);
    check_rf_counter(RfcBadAddr, 0);
    for (int i = 1; i < 19; i++) check_em_counter(i, 0);

    // run enable bit of CONTROL
    reg_write(RegOrbitLen, 120);
    reg_write(RegControl, 1);
    read_expect(RegControl, 1, "CONTROL after run enable");
    reg_write(RegControl, 0);
    read_expect(RegControl, 0, "CONTROL after run disable");
  endtask

  task automatic test_cfg_write_refused_busy();
    /*verilator no_inline_task*/
    int unsigned status;
    int unsigned coefficient = 32'h0F0F_1234;
    bcr_source_on = 1'b1;
    configure_run(200, 8, 0);
    reg_write(RegCoefH0, coefficient);
    reg_write(RegCoefGain0 + 3, 32'h4000_4000);
    read_expect(RegCoefH0, coefficient, "COEF_H0 written while idle");
    start_run();
    read_expect(RegCoefH0, coefficient, "COEF_H0 read while running");
    wait_crossings(300);

    // refused while running
    read_status(status);
    check_value("STATUS run and idle bits while running", status & 3, 2);
    reg_write(RegOrbitLen, 120);
    reg_write(RegCoefH0, 32'h1234_5678);
    reg_write(RegSelftest, 1);
    read_expect(RegOrbitLen, 200, "ORBIT_LEN after refused write");
    read_expect(RegCoefH0, coefficient, "COEF_H0 after refused write");
    check_rf_counter(RfcWriteRefused, 2);
    check_rf_counter(RfcSelftestRefused, 1);
    read_status(status);
    check_value("STATUS self-test busy after refused start", status[StatusStBusy], 0);

    // disable accepted, run still active until the next orbit start
    wait_model(0);
    reg_write(RegControl, 0);
    reg_write(RegOrbitLen, 150);
    check_value("model run still active when the write lands", exp_rfc[RfcWriteRefused], 3);
    do @(model_stepped); while (cur.run);
    wait_idle();
    read_expect(RegOrbitLen, 200, "ORBIT_LEN after write between disable and stop");
    check_rf_counter(RfcWriteRefused, 3);

    // accepted again once idle
    reg_write(RegOrbitLen, 120);
    reg_write(RegCoefH0, 32'h1234_5678);
    read_expect(RegOrbitLen, 120, "ORBIT_LEN once idle");
    read_expect(RegCoefH0, 32'h1234_5678, "COEF_H0 once idle");
    check_rf_counter(RfcWriteRefused, 3);
  endtask

  task automatic test_run_refused_short_orbit();
    /*verilator no_inline_task*/
    int unsigned status;
    int lengths[2] = '{MinOrbit - 1, NumSlots + 1};

    // orbit lengths outside 80 to NUM_SLOTS are stored, the run enable is refused
    foreach (lengths[i]) begin
      reg_write(RegOrbitLen, lengths[i]);
      read_expect(RegOrbitLen, lengths[i], "ORBIT_LEN stores any 13-bit value");
      reg_write(RegControl, 1);
      read_expect(RegControl, 0, $sformatf("CONTROL after enable with L = %0d", lengths[i]));
      read_status(status);
      check_value("STATUS run after refused enable", status[StatusRun], 0);
      check_rf_counter(RfcRunRefused, i + 1);
      reg_write(RegOrbitLen, MinOrbit);
    end

    // illegal nibble size and depth are refused at the write
    reg_write(RegNibbleSize, 7);
    reg_write(RegNibbleSize, 13);
    reg_write(RegAfterglowK, 129);
    read_expect(RegNibbleSize, 8, "NIBBLE_SIZE after writes of 7 and 13");
    read_expect(RegAfterglowK, 0, "AFTERGLOW_K after a write of 129");
    check_rf_counter(RfcWriteRefused, 3);

    // the minimum orbit length is accepted
    write_coefficients();
    reg_write(RegOrbitLen, MinOrbit);
    reg_write(RegControl, 1);
    read_expect(RegControl, 1, "CONTROL after enable with L = 80");
    do @(model_stepped); while (!cur.run);
    wait_crossings(100);
    read_status(status);
    check_value("STATUS run with L = 80", status[StatusRun], 1);
    check_rf_counter(RfcRunRefused, $size(lengths));
  endtask

  task automatic send_two_reads(int chip_first, int chip_second, int gap, output int first_last);
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    frame_read(chip_first, RegId, bits);
    repeat (gap) bits.push_back(1'b0);
    frame_read(chip_second, RegId, bits);
    while (crossing < last_read_crossing + 40) @(strobe_event);
    send_bits(bits, last);
    first_last = last - 32 - gap;
    if (trace) $display("%0t trace: reads to chips %0d and %0d end in crossings %0d and %0d", $time,
                        chip_first, chip_second, first_last, last);
    last_read_crossing = last;
    while (crossing < last + 40) @(strobe_event);
  endtask

  task automatic test_read_back_to_back();
    /*verilator no_inline_task*/
    int first;
    int unsigned data;
    int refused = 0;

    // same chip, back to back
    send_two_reads(ChipA, ChipA, 0, first);
    if (check_readback(ChipA, first, data)) check_value("first read data", data, IdValue);
    check_no_readback(first + 39, first + 32 + 38, "refused second read");
    refused++;

    // two chips, back to back
    send_two_reads(ChipA, ChipB, 0, first);
    if (check_readback(ChipA, first, data)) check_value("first read data", data, IdValue);
    check_no_readback(first + 39, first + 32 + 38, "refused read to chip B");
    refused++;

    // 35 crossings apart is still refused
    send_two_reads(ChipB, ChipA, 3, first);
    if (check_readback(ChipB, first, data)) check_value("chip B read data", data, IdValue);
    check_no_readback(first + 39, first + 35 + 38, "read 35 crossings later");
    refused++;

    // 36 crossings apart is the minimum spacing
    send_two_reads(ChipA, ChipB, 4, first);
    if (check_readback(ChipA, first, data)) check_value("chip A read data", data, IdValue);
    if (check_readback(ChipB, first + 36, data)) check_value("chip B read data", data, IdValue);

    check_value("model refused reads", exp_rfc[RfcReadBusy], refused);
    check_rf_counter(RfcReadBusy, refused, ChipA);
    check_rf_counter(RfcReadBusy, refused, ChipB);
  endtask

  function automatic void plan_bcr(int nibble, int index, int delta);
    bcr_plan[longint'(nibble) * 4096 + index] = delta;
  endfunction

  task automatic check_bcr_counters();
    /*verilator no_inline_task*/
    check_em_counter(EvBcrEarly, exp_ev[EvBcrEarly]);
    check_em_counter(EvBcrLate, exp_ev[EvBcrLate]);
    check_em_counter(EvBcrMissing, exp_ev[EvBcrMissing]);
    check_em_counter(EvBcrJump, exp_ev[EvBcrJump]);
    check_em_counter(EvNibOpen, exp_ev[EvNibOpen]);
  endtask

  task automatic test_bcr_early_late_missing();
    /*verilator no_inline_task*/
    int last_orbit = (1 << 8) - 1;
    bcr_source_on = 1'b1;
    configure_run(MinOrbit, 8, 0);

    // nibble 0: middle orbits, and late into the restart orbit of nibble 1
    plan_bcr(0, 10, 1);
    plan_bcr(0, 13, BcrMissingPlan);
    plan_bcr(0, 100, -2);
    plan_bcr(0, 103, 3);
    plan_bcr(0, last_orbit - 3, BcrMissingPlan);
    plan_bcr(0, last_orbit, 1);

    // nibble 1: missing in the restart orbit, early late in the nibble
    plan_bcr(1, 0, BcrMissingPlan);
    plan_bcr(1, 3, -1);
    plan_bcr(1, 200, 1);
    plan_bcr(1, last_orbit - 3, -1);

    // nibble 2: early in the restart orbit, missing in the last orbits, late by 4 into nibble 3
    plan_bcr(2, 0, -1);
    plan_bcr(2, 3, 2);
    plan_bcr(2, last_orbit - 2, BcrMissingPlan);
    plan_bcr(2, last_orbit, 4);

    start_run();
    do @(model_stepped); while (!(cur.nibble == 3 && cur.index == 3));
    check_value("model jumps", exp_ev[EvBcrJump], 0);
    check_value("model early", exp_ev[EvBcrEarly], 4);
    check_value("model late", exp_ev[EvBcrLate], 6);
    check_value("model missing", exp_ev[EvBcrMissing], 4);
    check_bcr_counters();
  endtask

  task automatic test_bcr_adoption_after_restart();
    /*verilator no_inline_task*/
    int last_orbit = (1 << 8) - 1;
    bcr_source_on = 1'b1;
    configure_run(MinOrbit, 8, 0);
    start_run();

    // late by 5 from the second last orbit of nibble 1 on, so the second late BCR falls in the
    // restart orbit of nibble 2 and the third is adopted in its second orbit
    do @(model_stepped); while (!(cur.nibble == 1 && cur.index == last_orbit - 1 && cur.bunch == 2));
    bcr_perm_delta = 5;

    // the deferred BCR is classified before the adopting one arrives
    do @(model_stepped); while (!(cur.nibble == 2 && cur.index == 0 && cur.bunch == 8));
    check_value("model late before adoption", exp_ev[EvBcrLate], 2);
    check_em_counter(EvBcrLate, exp_ev[EvBcrLate]);
    do @(model_stepped); while (!(cur.nibble == 2 && cur.index == 4));
    check_value("model late", exp_ev[EvBcrLate], 3);
    check_value("model jumps", exp_ev[EvBcrJump], 1);
    do @(model_stepped); while (!(cur.nibble == 3 && cur.index == 2));
    check_bcr_counters();
  endtask

  task automatic test_strobe_shift_relock();
    /*verilator no_inline_task*/
    int unsigned status;
    longint strobe_mark;
    longint xing_mark;
    int shifts[2] = '{1, 11};
    bcr_source_on = 1'b1;
    configure_run(MinOrbit, 8, 0);
    start_run();
    wait_crossings(20);

    foreach (shifts[i]) begin
      int nibble = i;
      do @(model_stepped); while (!(cur.nibble == nibble && cur.index == 60 && cur.bunch == 30));
      strobe_mark = strobe_total;
      xing_mark = xing_total;
      strobe_bad_nibble = cur.nibble;
      strobe_shift = shifts[i];
      wait_crossings(200);
      check_value($sformatf("crossings against strobes after shift by %0d", shifts[i]),
                  xing_total - xing_mark, strobe_total - strobe_mark);
      read_status(status);
      check_value("STATUS locked after relock", status[StatusLocked], 1);
      do @(model_stepped);
      while (!(cur.nibble == nibble && cur.index == nibble_orbits() - 1 && cur.bunch == MinOrbit - 1));
      if (!dut.ctx_bus.ctx.nib_bad) fail($sformatf("nibble %0d not marked after strobe shift", nibble));
      check_value($sformatf("crossings against strobes to the end of nibble %0d", nibble),
                  xing_total - xing_mark, strobe_total - strobe_mark);
    end
    do @(model_stepped); while (!(cur.nibble == strobe_bad_nibble + 1 && cur.index == 5));
    strobe_bad_nibble = -1000;
    do @(model_stepped); while (!(cur.index == 10));
    if (exp_ev[EvStrobe] != 0) fail("model raised strobe events");
    reg_read(RegEmCount0 + EvStrobe, status);
    if (status == 0) fail("no EV_STROBE counted after two strobe shifts");
    check_bcr_counters();
  endtask

  // Forces and releases are made by processes woken by a request, as in the top-level testbench. A
  // suspendable process that writes a design signal makes a Verilator build evaluate the logic behind
  // it again at every clock edge.
  logic [31:0] copy_value;
  logic [31:0] copy_mask;
  event copy_force_request;
  event copy_release_request;

  always @(copy_force_request) begin
    copy_value = `TB_ORBIT_LEN_COPY;
    force `TB_ORBIT_LEN_COPY = copy_value ^ copy_mask;
  end

  always @(copy_release_request) release `TB_ORBIT_LEN_COPY;

  task automatic test_cfg_upset_outvoted();
    int unsigned votes;
    bcr_source_on = 1'b1;
    configure_run(100, 8, 0);
    start_run();
    wait_crossings(250);

    // one copy flipped for one cycle while running
    do @(model_stepped); while (cur.bunch != 40);
    @(negedge clk);
    copy_mask = 32'h40;
    ->copy_force_request;
    @(negedge clk);
    ->copy_release_request;
    wait_crossings(300);
    read_expect(RegOrbitLen, 100, "ORBIT_LEN after one-copy upset");
    reg_read(RegRfCount0 + RfcCfgVote, votes);
    if (votes < 1 || votes > 3) fail($sformatf("RFC_CFG_VOTE is %0d after a one-cycle upset", votes));

    // again while idle, on a different bit
    reg_write(RegControl, 0);
    do @(model_stepped); while (cur.run);
    wait_idle();
    @(negedge clk);
    copy_mask = 32'h1;
    ->copy_force_request;
    @(negedge clk);
    ->copy_release_request;
    wait_crossings(300);
    read_expect(RegOrbitLen, 100, "ORBIT_LEN after idle upset");
    reg_read(RegRfCount0 + RfcCfgVote, votes);
    if (votes < 2 || votes > 6) fail($sformatf("RFC_CFG_VOTE is %0d after two upsets", votes));
  endtask

  task automatic test_reset_mid_traffic();
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    int unsigned data;
    int first;
    bcr_source_on = 1'b1;
    configure_run(120, 8, 60);
    start_run();
    wait_crossings(400);
    reg_read(RegId + 'h3FF, data);
    check_rf_counter(RfcBadAddr, 1);

    read_expect(RegBcOffset, 60, "BC_OFFSET before the soft reset");

    // soft reset, a read-back running across it and a read starting in its first crossing
    wait_model(20);
    send_fast(OpcSreset);
    wait_model(119 - 36);
    bits.delete();
    frame_read(ChipA, RegBcOffset, bits);
    send_bits(bits, first);
    if (trace) $display("%0t trace: read across the soft reset ends in crossing %0d", $time, first);
    wait_model(0);
    if (!expect_soft_pulse) fail("model: soft reset does not act at this orbit start");
    bits.delete();
    frame_read(ChipA, RegOrbitLen, bits);
    send_bits_now(bits);
    wait (bits_sent == bits_queued);
    last = last_bit_crossing;
    while (crossing < last + 40) @(strobe_event);
    if (check_readback(ChipA, first, data)) check_value("read-back across soft reset", data, 60);
    if (check_readback(ChipA, last, data)) check_value("read in the first crossing after soft reset", data, 120);
    last_read_crossing = last;
    check_rf_counter(RfcBadAddr, 1);
    check_rf_counter(RfcReadBusy, 0);
    read_expect(RegControl, 1, "CONTROL after soft reset");
    check_em_counter(EvNibOpen, exp_ev[EvNibOpen]);

    // hardware reset during a read-back
    bits.delete();
    frame_read(ChipA, RegOrbitLen, bits);
    send_bits(bits, last);
    wait_crossings(10);
    cmd_queue.delete();
    bits_queued = bits_sent;
    checking = 1'b0;
    hardware_reset(3);
    checking = 1'b1;
    @(posedge clk);
    if (rdbk_oe_a || tvalid_a) fail("outputs not low in the cycle after reset");

    // write frame starting in the first crossing after reset is lost to the idle guard
    bcr_source_on = 1'b0;
    @(strobe_event);
    bits.delete();
    frame_write(ChipA, RegBcOffset, 5, bits);
    send_bits_now(bits);
    wait (bits_sent == bits_queued);
    wait_crossings(IdleGuard + 2);
    read_expect(RegBcOffset, 0, "BC_OFFSET after frame lost to the guard");
    read_expect(RegOrbitLen, NumSlots, "ORBIT_LEN after hardware reset");
    read_expect(RegControl, 0, "CONTROL after hardware reset");
    check_rf_counter(RfcCmdGuard, exp_rfc[RfcCmdGuard]);
    if (exp_rfc[RfcCmdGuard] == 0) fail("model counted no guard ones");
    check_rf_counter(RfcBadAddr, 0);
  endtask

  // Words written before a hardware reset in a run read 0 after it, and the clear holds off the block
  task automatic test_coef_clear_after_reset();
    /*verilator no_inline_task*/
    int unsigned status;
    int clear_cycles;
    bcr_source_on = 1'b1;
    for (int i = 0; i < 64; i++) reg_write(RegCoefH0 + i, 32'h0800_0400 + i);
    for (int i = 0; i < 16; i++) reg_write(RegCoefGain0 + i, 32'h4000_4000 + i);
    for (int i = 0; i < FillWords; i++) reg_write(RegCoefFill0 + i, 32'h5555_AAAA ^ i);
    reg_write(RegOrbitLen, 120);
    start_run();
    wait_crossings(300);
    read_expect(RegCoefGain0 + 3, 32'h4000_4003, "COEF_GAIN3 before the hardware reset");

    // hardware reset in the run
    cmd_queue.delete();
    bits_queued = bits_sent;
    checking = 1'b0;
    hardware_reset(3);
    checking = 1'b1;
    #0.1;
    if (dut.u_regfile.coef_init !== 1'b1) fail("coefficient clear not running after reset");
    if (dut.u_regfile.idle !== 1'b0) fail("block idle during the coefficient clear");
    clear_cycles = 1;
    while (dut.u_regfile.coef_init === 1'b1 && clear_cycles <= ClearBound) begin
      @(posedge clk);
      #0.1;
      if (dut.u_regfile.coef_init === 1'b1) clear_cycles++;
    end
    if (dut.u_regfile.coef_init !== 1'b0) fail("coefficient clear not ended within its bound");
    check_value("cycles of the coefficient clear", clear_cycles, CoefWords);

    // every word reads 0 and the copies agree
    wait_crossings(IdleGuard + 2);
    read_status(status);
    check_value("STATUS after the coefficient clear", status, 32'h5);
    for (int i = 0; i < 64; i++) read_expect(RegCoefH0 + i, 0, "COEF_H after hardware reset");
    for (int i = 0; i < 16; i++) read_expect(RegCoefGain0 + i, 0, "COEF_GAIN after hardware reset");
    for (int i = 0; i < FillWords; i++) read_expect(RegCoefFill0 + i, 0, "COEF_FILL after hardware reset");
    check_rf_counter(RfcCoefVote, 0);
    check_rf_counter(RfcRunRefused, 0);
    check_rf_counter(RfcWriteRefused, 0);

    // a run starts again
    configure_run(MinOrbit, 8, 0);
    reg_write(RegControl, 1);
    read_expect(RegControl, 1, "CONTROL after enable following the clear");
    do @(model_stepped); while (!cur.run);
    wait_crossings(100);
    read_status(status);
    check_value("STATUS run after the clear", status[StatusRun], 1);
    check_value("STATUS coef_init after the clear", status[StatusCoefInit], 0);
  endtask

  task automatic send_fast(bit [7:0] opcode);
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    frame_fast(opcode, bits);
    send_bits(bits, last);
  endtask

  task automatic test_orbit_start_commands();
    /*verilator no_inline_task*/
    int last_orbit = (1 << 8) - 1;
    bcr_source_on = 1'b1;
    configure_run(100, 8, 10);
    start_run();

    // ECR and nibble start in ordinary orbits
    do @(model_stepped); while (!(cur.index == 8 && cur.bunch == 40));
    send_fast(OpcEcr);
    do @(model_stepped); while (!(cur.index == 12 && cur.bunch == 40));
    send_fast(OpcNstart);
    do @(model_stepped); while (!(cur.index == 0 && cur.bunch == 30));
    if (!cur.discard) fail("model: nibble start gave no discard restart");

    // ECR during a restart orbit acts at the orbit start after it
    send_fast(OpcEcr);
    do @(model_stepped); while (!(cur.index == 3));

    // ECR and nibble start in the last orbit of a nibble wait past the restart orbit
    do @(model_stepped); while (!(cur.index == last_orbit && cur.bunch == 20));
    send_fast(OpcEcr);
    send_fast(OpcNstart);

    // nibble start during the discard restart orbit
    do @(model_stepped); while (!(cur.nibble == 3 && cur.index == 0 && cur.bunch == 50));
    send_fast(OpcNstart);
    do @(model_stepped); while (!(cur.index == 4));
    check_em_counter(EvNibOpen, exp_ev[EvNibOpen]);
    check_value("model nibble starts since the clear", exp_ev[EvNibOpen], 4);
    check_bcr_counters();
  endtask

  // A jump in the last orbit to bunch 0 stays in its own nibble, which ends one orbit later
  task automatic test_bcr_jump_at_nibble_end();
    /*verilator no_inline_task*/
    int last_orbit = (1 << 8) - 1;
    int jump_bunch = MinOrbit - 1 - 5;
    bcr_source_on = 1'b1;
    configure_run(MinOrbit, 8, 0);
    start_run();

    // early by 5 from the second last orbit of nibble 1, so the BCR of its last orbit is adopted
    do @(model_stepped); while (!(cur.nibble == 1 && cur.index == last_orbit - 1 && cur.bunch == 2));
    bcr_perm_delta = -5;
    do @(model_stepped); while (!(cur.nibble == 1 && cur.index == last_orbit && cur.bunch == jump_bunch));
    @(model_stepped);
    check_value("model bunch after the jump", cur.bunch, 0);
    check_value("model nibble after the jump", cur.nibble, 1);
    check_value("model jumps", exp_ev[EvBcrJump], 1);
    @(model_stepped);
    check_value("bunch after the jump", dut.ctx_bus.ctx.bunch, 0);
    if (!dut.ctx_bus.ctx.nib_bad) fail("crossing after the jump not marked");

    // the next nibble opens clean at the orbit start after
    do @(model_stepped); while (!(cur.nibble == 2 && cur.index == 0 && cur.bunch == 1));
    if (dut.ctx_bus.ctx.nib_bad) fail("nibble after the jump marked");
    do @(model_stepped); while (!(cur.nibble == 3 && cur.index == 1));
    wait_crossings(MinOrbit);
    check_bcr_counters();
    wait_crossings(400);

    foreach (rec_map7[nibble]) begin
      $display("tb_ctrl: record of nibble %0d, valid groups 0x%08h, map word 7 0x%08h", nibble,
               rec_valid_groups[nibble], rec_map7[nibble]);
    end
    for (int nibble = 1; nibble <= 2; nibble++) begin
      if (!rec_map7.exists(nibble)) begin
        fail($sformatf("no record of nibble %0d", nibble));
      end else begin
        bit bad = (nibble == 1);
        check_value($sformatf("nibble %0d all_invalid", nibble), rec_map7[nibble][MapAllInvalid], bad);
        check_value($sformatf("nibble %0d bcr_jump", nibble), rec_map7[nibble][MapBcrJump], bad);
        if (bad && rec_valid_groups[nibble] != 0) fail("valid groups left in the nibble of the jump");
        if (!bad && rec_valid_groups[nibble] == 0) fail("no valid group in the nibble after the jump");
      end
    end
  endtask

  // A late strobe whose first mismatch lies in the last crossing of a nibble marks that nibble
  task automatic test_strobe_slip_at_nibble_end();
    /*verilator no_inline_task*/
    int last_orbit = (1 << 8) - 1;
    bcr_source_on = 1'b1;
    configure_run(MinOrbit, 8, 0);
    start_run();

    // The nibble boundary moves with the mark, which the context model does not follow, so the
    // records are checked instead.
    do @(model_stepped); while (!(cur.nibble == 1 && cur.index == last_orbit && cur.bunch == MinOrbit - 2));
    checking = 1'b0;
    strobe_shift = 3;
    do @(model_stepped); while (!(cur.nibble == 3 && cur.index == 1));
    wait_crossings(400);

    foreach (rec_map7[nibble]) begin
      $display("tb_ctrl: record of nibble %0d, valid groups 0x%08h, map word 7 0x%08h", nibble,
               rec_valid_groups[nibble], rec_map7[nibble]);
    end
    for (int nibble = 1; nibble <= 2; nibble++) begin
      if (!rec_map7.exists(nibble)) begin
        fail($sformatf("no record of nibble %0d", nibble));
      end else begin
        bit bad = (nibble == 1);
        check_value($sformatf("nibble %0d all_invalid", nibble), rec_map7[nibble][MapAllInvalid], bad);
        check_value($sformatf("nibble %0d strobe", nibble), rec_map7[nibble][MapStrobe], bad);
        if (bad && rec_valid_groups[nibble] != 0) fail("valid groups left in the nibble of the slip");
        if (!bad && rec_valid_groups[nibble] == 0) fail("no valid group in the nibble after the slip");
      end
    end
  endtask

  // Nibble starts, then run stop and start pairs, at consecutive orbit starts after a boundary. The
  // opening that would reuse the tag of the nibble still being corrected (K = 128) must wait for
  // its record, with the ECR sent beside it.
  task automatic wait_orbit_start_after(int nibble, int index);
    /*verilator no_inline_task*/
    do @(model_stepped); while (!(cur.nibble == nibble && cur.index == index && cur.bunch == 4));
  endtask

  task automatic wait_nibble(int nibble, int orbits, string what);
    /*verilator no_inline_task*/
    for (int i = 0; i < orbits * MinOrbit && (cur.nibble != nibble || alt_valid); i++) begin
      @(model_stepped);
    end
    if (cur.nibble != nibble) fail($sformatf("%s: nibble %0d not opened", what, nibble));
  endtask

  task automatic check_record(int nibble, bit expected);
    /*verilator no_inline_task*/
    if (rec_map7.exists(nibble) != expected) begin
      fail($sformatf("record of nibble %0d %s", nibble, expected ? "missing" : "sent"));
    end else if (expected && rec_map7[nibble][MapAllInvalid]) begin
      fail($sformatf("record of nibble %0d marked all invalid", nibble));
    end
  endtask

  task automatic test_nibble_start_held_tag();
    /*verilator no_inline_task*/
    int last_orbit = (1 << 8) - 1;
    int waits;
    configure_run(MinOrbit, 8, 0);
    reg_write(RegAfterglowK, 128);
    start_run();

    // nibble 0 ends and nibble 1 opens; starts act at the next two orbit starts (nibbles 2, 3)
    wait_orbit_start_after(0, last_orbit);
    send_fast(OpcNstart);
    wait_orbit_start_after(2, 0);
    send_fast(OpcNstart);
    wait_orbit_start_after(3, 0);
    send_fast(OpcNstart);
    send_fast(OpcEcr);
    wait_nibble(4, 16, "nibble start on a held tag");
    waits = held_waits;
    $display("tb_ctrl: nibble 4 opens at orbit %0d after %0d waits", cur.orbit, waits);
    if (waits == 0) fail("no orbit start waited for the tag of nibble 0");
    wait_crossings(40);
    check_record(0, 1'b1);
    for (int nibble = 1; nibble <= 3; nibble++) check_record(nibble, 1'b0);

    // nibble 4 ends; the run stops and starts in turn, and the third start would open tag 0
    wait_orbit_start_after(4, last_orbit);
    for (int pair = 0; pair < 3; pair++) begin
      wait_model(4);
      reg_write(RegControl, 0);
      wait_model(4);
      reg_write(RegControl, 1);
    end
    wait_nibble(8, 16, "run start on a held tag");
    $display("tb_ctrl: nibble 8 opens at orbit %0d after %0d waits", cur.orbit, held_waits - waits);
    if (held_waits == waits) fail("no orbit start waited for the tag of nibble 4");
    wait_crossings(40);
    check_record(4, 1'b1);
    for (int nibble = 5; nibble <= 7; nibble++) check_record(nibble, 1'b0);
    do @(model_stepped); while (!(cur.index == 2));
    check_em_counter(EvNibOpen, exp_ev[EvNibOpen]);
    check_value("model nibble openings since the clear", exp_ev[EvNibOpen], 8);
  endtask

  // The sink stalls on the record of nibble 0 for four nibbles, so nibble 1 waits in its slot while
  // nibbles 2 to 4 are dropped, and the boundary that opens nibble 5 reopens the held tag 1. Scan mode
  // at n = 4 keeps the nibbles short.
  task automatic check_header(int nibble, longint first_orbit, int skip);
    /*verilator no_inline_task*/
    if (!rec_first_orbit.exists(nibble)) begin
      fail($sformatf("no record of nibble %0d", nibble));
    end else begin
      check_value($sformatf("nibble %0d first orbit", nibble), rec_first_orbit[nibble],
                  first_orbit & 32'hFFFF_FFFF);
      check_value($sformatf("nibble %0d skip count", nibble), rec_skip[nibble], skip);
    end
  endtask

  // Word 7 holds the BCR flags and count; every other map word is 0 without hits
  task automatic check_map(int nibble, int unsigned word7, int unsigned scan);
    /*verilator no_inline_task*/
    if (!rec_map.exists(nibble)) return;
    for (int i = 0; i < MapWords; i++) begin
      check_value($sformatf("nibble %0d map word %0d", nibble, WordMap7 + i), rec_map[nibble][i],
                  i == 0 ? word7 : 0);
    end
    check_value($sformatf("nibble %0d scan word", nibble), rec_scan[nibble], scan);
  endtask

  // The missing BCRs of nibble 1, and of nibble 5 before the sink lets go, belong in both records. An
  // early and a missing BCR of nibble 5 after that belong in the record of nibble 5 alone.
  task automatic test_held_tag_reopened_by_boundary();
    /*verilator no_inline_task*/
    int size = 4;
    int last_orbit = (1 << size) - 1;
    int unsigned scan_word = 32'h8000_0000;
    bcr_source_on = 1'b1;
    reg_write(RegScanControl, 1);
    configure_run(MinOrbit, size, 0);
    plan_bcr(1, 5, BcrMissingPlan);
    plan_bcr(5, 1, BcrMissingPlan);
    plan_bcr(5, 9, -1);
    plan_bcr(5, 12, BcrMissingPlan);
    start_run();

    wait_orbit_start_after(0, last_orbit);
    tready_a = 1'b0;
    wait_orbit_start_after(5, 3);
    if (rec_first_orbit.size() != 0) fail("a record ended while the sink stalled");
    tready_a = 1'b1;
    wait_orbit_start_after(6, 8);

    foreach (rec_first_orbit[nibble]) begin
      $display("tb_ctrl: record of nibble %0d, first orbit %0d, skip %0d, map word 7 0x%08h", nibble,
               rec_first_orbit[nibble], rec_skip[nibble], rec_map7[nibble]);
    end
    check_header(0, open_orbit[0], 0);
    check_header(1, open_orbit[1], 0);
    check_header(5, open_orbit[5], 3);
    for (int nibble = 2; nibble <= 4; nibble++) check_record(nibble, 1'b0);
    check_value("records sent", rec_first_orbit.size(), 3);
    check_map(0, 0, scan_word);
    check_map(1, 32'h0000_2002, scan_word);
    check_map(5, 32'h0000_A004, scan_word);
    check_value("model early", exp_ev[EvBcrEarly], 1);
    check_value("model late", exp_ev[EvBcrLate], 0);
    check_value("model missing", exp_ev[EvBcrMissing], 3);
    check_bcr_counters();
  endtask

  // AUXILIARY EVENTS
  // The events are forced onto the auxiliary histogram's event port, one per cycle, which is more
  // than the unit raises (one per crossing), so the map counts saturate within one nibble.
  localparam int SaturatingEvents = 65540;

  logic aux_drive_valid = 1'b0;
  ulm_pkg::ulm_event_t aux_drive_ev = '0;

  event aux_force_request;
  event aux_release_request;
  event idle_force_request;
  event idle_release_request;

  always @(aux_force_request) begin
    force dut.err_aux.valid = aux_drive_valid;
    force dut.err_aux.ev = aux_drive_ev;
  end

  always @(aux_release_request) begin
    release dut.err_aux.valid;
    release dut.err_aux.ev;
  end

  always @(idle_force_request) force dut.stat.aux_idle = 1'b0;
  always @(idle_release_request) release dut.stat.aux_idle;

  task automatic drive_aux_event(ulm_pkg::ulm_ev_e code, int tag, int unsigned a);
    /*verilator no_inline_task*/
    @(negedge clk);
    aux_drive_valid = 1'b1;
    aux_drive_ev = '{code: code, tag: 2'(tag), a: a, b: 32'd0};
    ->aux_force_request;
  endtask

  task automatic stop_aux_events();
    /*verilator no_inline_task*/
    @(negedge clk);
    aux_drive_valid = 1'b0;
    ->aux_force_request;
    @(negedge clk);
    ->aux_release_request;
  endtask

  task automatic check_aux_words(int nibble, int unsigned count, int unsigned first);
    /*verilator no_inline_task*/
    if (!rec_aux_count.exists(nibble)) begin
      fail($sformatf("no record of nibble %0d", nibble));
    end else begin
      check_value($sformatf("nibble %0d map word 15", nibble), rec_aux_count[nibble], count);
      check_value($sformatf("nibble %0d map word 16", nibble), rec_aux_first[nibble], first);
    end
  endtask

  // Nibble 1 gets a few events with the lowest bunch arriving second, nibble 2 enough of both codes
  // to saturate, with the lowest bunch last. Events of tag 3 sent during nibble 1 are cleared when
  // nibble 3 opens.
  task automatic test_aux_events_map();
    /*verilator no_inline_task*/
    int unsigned status;
    int sbe = 0;
    int dbe = 0;

    // The events and the busy flag are forced at the unit's outputs while its section is off, which
    // its own checker would flag.
    $assertoff(0, dut.u_aux_hist);

    // refused while the auxiliary histogram is busy
    ->idle_force_request;
    aux_busy = 1'b1;
    read_status(status);
    check_value("STATUS idle bit with the auxiliary histogram busy", status[StatusIdle], 0);
    reg_write(RegRecordSections, 1);
    reg_write(RegOotWindow0 + 1, 32'h0000_2801);
    reg_write(RegSelftest, 1);
    read_shadow(RegRecordSections);
    read_shadow(RegOotWindow0 + 1);
    check_rf_counter(RfcWriteRefused, 2);
    check_rf_counter(RfcSelftestRefused, 1);
    ->idle_release_request;
    aux_busy = 1'b0;
    reg_write(RegCoincPair0, 32'h1F03_0201);
    read_shadow(RegCoincPair0);
    check_rf_counter(RfcWriteRefused, 2);

    bcr_source_on = 1'b1;
    configure_run(MinOrbit, 8, 0);
    start_run();

    wait_orbit_start_after(1, 2);
    drive_aux_event(ulm_pkg::EV_AUX_SBE, 1, 33);
    drive_aux_event(ulm_pkg::EV_AUX_DBE, 1, 40);
    drive_aux_event(ulm_pkg::EV_AUX_DBE, 1, 32'hFFFF_F00C);
    drive_aux_event(ulm_pkg::EV_AUX_SBE, 1, 12);
    drive_aux_event(ulm_pkg::EV_AUX_DBE, 3, 2);
    drive_aux_event(ulm_pkg::EV_AUX_SBE, 3, 2);
    drive_aux_event(ulm_pkg::EV_AUX_DBE, 1, 70);
    drive_aux_event(ulm_pkg::EV_AUX_SBE, 1, 70);
    stop_aux_events();
    sbe += 4;
    dbe += 4;

    wait_orbit_start_after(2, 2);
    for (int i = 0; i < SaturatingEvents; i++) drive_aux_event(ulm_pkg::EV_AUX_SBE, 2, i % MinOrbit);
    for (int i = 0; i < SaturatingEvents; i++) begin
      int unsigned bunch = (i == SaturatingEvents - 1) ? 32'h8000_0005 : 20 + i % 60;
      drive_aux_event(ulm_pkg::EV_AUX_DBE, 2, bunch);
    end
    stop_aux_events();
    if (cur.nibble != 2) fail($sformatf("saturating events ran into nibble %0d", cur.nibble));
    sbe += SaturatingEvents;
    dbe += SaturatingEvents;

    check_em_counter(EvAuxSbe, sbe);
    check_em_counter(EvAuxDbe, dbe);
    for (int i = NumEvCodes; i < 64; i++) check_em_counter(i, 0);

    wait_orbit_start_after(4, 8);
    check_aux_words(0, 0, 0);
    check_aux_words(1, 32'h0003_0003, 32'h8000_000C);
    check_aux_words(2, 32'hFFFF_FFFF, 32'h8000_0005);
    check_aux_words(3, 0, 0);
    check_em_counter(EvAuxSbe, sbe);
    check_em_counter(EvAuxDbe, dbe);
    $asserton(0, dut.u_aux_hist);
  endtask

  // SCAN MODE
  localparam int StepGood = 0;
  localparam int StepBadParity = 1;
  localparam int StepBadMarker = 2;
  localparam int StepBadPad = 3;
  localparam int ScanFlag = 32'h8000_0000;
  localparam int ScanUncertain = 32'h4000_0000;
  localparam int ScanLength = 200;
  localparam int ScanOffset = 100;          // BCR frames sit in bunches 92 to 99
  localparam int ScanSize = 4;

  function automatic void frame_step(int number, int kind, ref bit bits[$]);
    bit payload[$];
    bit parity = 1'b0;
    for (int i = 15; i >= 0; i--) payload.push_back(number[i]);
    foreach (payload[i]) parity ^= payload[i];
    payload.push_back(parity ^ (kind == StepBadParity));
    for (int i = 0; i < 4; i++) payload.push_back(1'b0);
    frame_fast(OpcStep, bits);
    frame_groups(payload, bits);
    if (kind == StepBadMarker) bits[16] = 1'b0;
    if (kind == StepBadPad) bits[28] = 1'b1;
  endfunction

  // The last bit lands in the given crossing of the model, index -1 meaning any orbit
  task automatic send_step_at(int number, int nibble, int index, int last_bunch, int kind = StepGood);
    /*verilator no_inline_task*/
    bit bits[$];
    longint target;
    int first_bunch = last_bunch - (StepFrameBits - 1);
    frame_step(number, kind, bits);
    if (index >= 0 && (cur.nibble > nibble || (cur.nibble == nibble && cur.index > index))) begin
      fail($sformatf("testbench: step %0d planned for nibble %0d orbit index %0d, model already at %0d, %0d",
                     number, nibble, index, cur.nibble, cur.index));
      return;
    end
    do @(model_stepped);
    while (!((index < 0 || (cur.nibble == nibble && cur.index == index)) && cur.bunch == first_bunch));
    if (cmd_queue.size() != 0) fail("testbench: command line busy at a timed step");
    foreach (bits[i]) cmd_queue.push_back(bits[i]);
    bits_queued += bits.size();
    target = bits_queued;
    wait (bits_sent >= target);
    @(model_stepped);
    if (kind == StepGood && scan_on()) begin
      if (step_accepted_at.bunch != last_bunch || (index >= 0 && (step_accepted_at.nibble != nibble ||
          step_accepted_at.index != index))) begin
        fail($sformatf("testbench: step %0d accepted at nibble %0d orbit index %0d bunch %0d", number,
                       step_accepted_at.nibble, step_accepted_at.index, step_accepted_at.bunch));
      end
    end
  endtask

  // The last bit lands in the first crossing of a nibble opened by a boundary
  task automatic send_step_into(int number, int nibble, int kind = StepGood);
    /*verilator no_inline_task*/
    bit bits[$];
    longint target;
    frame_step(number, kind, bits);
    do @(model_stepped);
    while (!(cur.nibble == nibble - 1 && cur.index == nibble_orbits() - 1 &&
             cur.bunch == orbit_length() - (StepFrameBits - 1)));
    if (cmd_queue.size() != 0) fail("testbench: command line busy at a timed step");
    foreach (bits[i]) cmd_queue.push_back(bits[i]);
    bits_queued += bits.size();
    target = bits_queued;
    wait (bits_sent >= target);
    @(model_stepped);
    if (kind == StepGood && (step_accepted_at.nibble != nibble || step_accepted_at.index != 0 ||
                             step_accepted_at.bunch != 0)) begin
      fail($sformatf("testbench: step %0d accepted at nibble %0d orbit index %0d bunch %0d", number,
                     step_accepted_at.nibble, step_accepted_at.index, step_accepted_at.bunch));
    end
  endtask

  task automatic send_step(int number, int kind = StepGood);
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    frame_step(number, kind, bits);
    send_bits(bits, last);
    wait_crossings(IdleGuard + 2);
  endtask

  task automatic configure_scan(int depth = 0, int length = ScanLength, int offset = ScanOffset);
    /*verilator no_inline_task*/
    write_coefficients();
    reg_write(RegOrbitLen, length);
    reg_write(RegBcOffset, offset);
    reg_write(RegAfterglowK, depth);
    reg_write(RegScanControl, 1);
    reg_write(RegNibbleSize, ScanSize);
  endtask

  task automatic wait_orbit(int nibble, int index, int bunch = 4);
    /*verilator no_inline_task*/
    do @(model_stepped); while (!(cur.nibble == nibble && cur.index == index && cur.bunch == bunch));
  endtask

  // Header of a nibble's record: number, first orbit, geometry, a clean map and the scan word. No
  // step may act inside the nibble's orbits.
  task automatic check_scan_record(int nibble, int unsigned scan_word);
    /*verilator no_inline_task*/
    longint first;
    int unsigned geometry;
    if (!rec_scan.exists(nibble)) begin
      fail($sformatf("no record of nibble %0d", nibble));
      return;
    end
    first = open_orbit[nibble];
    $display("tb_ctrl: record of nibble %0d, first orbit %0d, geometry 0x%08h, scan word 0x%08h", nibble,
             rec_first_orbit[nibble], rec_geometry[nibble], rec_scan[nibble]);
    geometry = {8'(shadow[RegAfterglowK]), 4'd0, 4'(shadow[RegNibbleSize]), 3'd0,
                13'(shadow[RegOrbitLen])};
    check_value($sformatf("nibble %0d first orbit", nibble), rec_first_orbit[nibble], first & 32'hFFFF_FFFF);
    check_value($sformatf("nibble %0d geometry", nibble), rec_geometry[nibble], geometry);
    check_value($sformatf("nibble %0d scan word", nibble), rec_scan[nibble], scan_word);
    check_value($sformatf("model scan word of nibble %0d", nibble),
                open_scan[nibble] | (nibble_uncertain.exists(nibble) ? ScanUncertain : 0), scan_word);
    check_value($sformatf("nibble %0d skip count", nibble), rec_skip[nibble], 0);
    for (int i = 0; i < MapWords; i++) begin
      check_value($sformatf("nibble %0d map word %0d", nibble, WordMap7 + i), rec_map[nibble][i], 0);
    end
    foreach (step_orbits[i]) begin
      if (step_orbits[i] > first && step_orbits[i] < first + nibble_orbits()) begin
        fail($sformatf("record of nibble %0d holds orbits %0d to %0d, a step acted at orbit %0d", nibble,
                       first, first + nibble_orbits() - 1, step_orbits[i]));
      end
    end
  endtask

  task automatic check_no_record(int nibble);
    /*verilator no_inline_task*/
    if (rec_order.size() == 0) fail("no record at all");
    foreach (rec_order[i]) begin
      if (rec_order[i] == nibble) fail($sformatf("record of abandoned nibble %0d sent", nibble));
    end
  endtask

  task automatic check_record_order(int expected[$]);
    /*verilator no_inline_task*/
    string seen = "";
    string wanted = "";
    foreach (rec_order[i]) seen = {seen, $sformatf(" %0d", rec_order[i])};
    foreach (expected[i]) wanted = {wanted, $sformatf(" %0d", expected[i])};
    $display("tb_ctrl: records of nibbles%s", seen);
    if (seen != wanted) fail($sformatf("records of nibbles%s, expected%s", seen, wanted));
  endtask

  task automatic check_scan_counters();
    /*verilator no_inline_task*/
    check_em_counter(EvNibOpen, exp_ev[EvNibOpen]);
    check_em_counter(EvScanOpen, exp_ev[EvScanOpen]);
    check_em_counter(EvStepUncertain, exp_ev[EvStepUncertain]);
    check_rf_counter(RfcStepIgnored, exp_rfc[RfcStepIgnored]);
    check_rf_counter(RfcCmdParity, exp_rfc[RfcCmdParity]);
    check_rf_counter(RfcCmdOpcode, exp_rfc[RfcCmdOpcode]);
  endtask

  function automatic void check_first_orbit(int nibble, int after, int orbits);
    check_value($sformatf("model first orbit of nibble %0d against nibble %0d", nibble, after),
                open_orbit[nibble], open_orbit[after] + orbits);
  endfunction

  task automatic test_scan_step_positions();
    /*verilator no_inline_task*/
    int last_orbit = (1 << ScanSize) - 1;
    bcr_source_on = 1'b1;
    configure_scan();
    start_run();

    // ordinary orbit
    send_step_at(16'h0011, 0, 5, 40);

    // last orbit of a nibble, and its last crossing
    wait_orbit(2, 0);
    send_step_at(16'h0023, 2, last_orbit, 40);
    wait_orbit(4, 0);
    send_step_at(16'hFFFE, 4, last_orbit, ScanLength - 1);

    // restart orbit after a readout
    wait_orbit(6, 0, 0);
    send_step_at(16'h0044, 6, 0, 40);

    // the later of two pending steps wins
    send_step_at(16'h0055, 7, 3, 31);
    send_step_at(16'h0067, 7, 3, ScanLength - 1);
    wait_orbit(9, 3);
    read_expect(RegScanStatus, ScanFlag | 16'h0067, "SCAN_STATUS");

    // first crossing of a restart orbit, then the last crossing before an ordinary orbit start
    send_step_into(16'h0077, 10);
    send_step_at(16'h0088, 11, 5, ScanLength - 1);

    // ECR and nibble start pending with a step at a boundary act there, and the number advances once
    wait_orbit(12, 0);
    send_step_at(16'h8000, 12, last_orbit, 31);
    send_fast(OpcEcr);
    send_fast(OpcNstart);
    wait_orbit(14, 4);

    check_first_orbit(1, 0, 6);
    check_first_orbit(3, 2, 1 << ScanSize);
    check_first_orbit(5, 4, 1 << ScanSize);
    check_first_orbit(7, 6, 1);
    check_first_orbit(8, 7, 4);
    check_first_orbit(11, 10, 1);
    check_first_orbit(12, 11, 6);
    check_value("model first orbit after the ECR", open_orbit[13], 0);
    check_record_order('{1, 3, 5, 8, 9, 13});
    check_scan_record(1, ScanFlag | 16'h0011);
    check_scan_record(3, ScanFlag | 16'h0023);
    check_scan_record(5, ScanFlag | 16'hFFFE);
    check_scan_record(8, ScanFlag | 16'h0067);
    check_scan_record(9, ScanFlag | 16'h0067);
    check_scan_record(13, ScanFlag | 16'h8000);
    check_value("model nibble openings since the clear", exp_ev[EvNibOpen], 14);
    check_scan_counters();
  endtask

  // Steps act at the three orbit starts after a boundary, so the third would open the tag of the
  // nibble still being corrected (K = 128) and waits for its record. Then the sink stalls inside a
  // record, the next nibble's map stays held, and steps at three boundaries in a row reopen its tag
  // without waiting. Every record keeps its own header, and the reopening nibble takes the
  // step-uncertain bit of the held map.
  task automatic test_scan_steps_back_to_back();
    /*verilator no_inline_task*/
    int last_orbit = (1 << ScanSize) - 1;
    int length = NumSlots;
    bcr_source_on = 1'b1;
    configure_scan(128, length, length - 56);
    start_run();

    // opening of a held tag waits
    send_step_at(16'h0101, 1, 0, 40);
    send_step_at(16'h0202, 2, 0, 40);
    send_step_at(16'h0303, 3, 0, 40);
    send_fast(OpcEcr);

    // a step arriving during the wait replaces the number
    do @(model_stepped); while (alt_valid || (held_waits == 0 && cur.nibble == 3));
    if (held_waits == 0) fail("no orbit start waited for the tag of nibble 0");
    wait_crossings(8);
    send_step(16'h0406);
    wait_nibble(4, 16, "scan step on a held tag");
    $display("tb_ctrl: nibble 4 opens at orbit %0d after %0d waits", cur.orbit, held_waits);
    if (held_waits < 2) fail("the tag of nibble 0 was released before the replacing step could wait");

    // boundaries reopen a held tag
    wait_orbit(5, 0);
    wait (tvalid_a);
    @(negedge clk);
    tready_a = 1'b0;
    send_step_at(16'h0505, 5, 10, 40, StepBadParity);
    for (int nibble = 6; nibble <= 8; nibble++) begin
      wait_orbit(nibble, 0);
      send_step_at(nibble * 16'h0101, nibble, last_orbit, 40);
    end
    wait_orbit(9, 3);
    if (rec_order.size() != 1) fail("a record ended while the sink stalled");
    tready_a = 1'b1;
    wait_orbit(10, 12);

    check_first_orbit(2, 1, 1);
    check_first_orbit(3, 2, 1);
    check_value("model first orbit of nibble 4, opened with an ECR", open_orbit[4], 0);
    check_first_orbit(7, 6, 1 << ScanSize);
    check_first_orbit(9, 8, 1 << ScanSize);
    check_record_order('{0, 4, 5, 9});
    check_scan_record(0, ScanFlag);
    check_scan_record(4, ScanFlag | 16'h0406);
    check_scan_record(5, ScanFlag | ScanUncertain | 16'h0406);
    check_scan_record(9, ScanFlag | ScanUncertain | 16'h0808);
    check_scan_counters();
  endtask

  // As in the back-to-back test, but a soft reset goes with the third step, so it opens the tag of
  // the nibble in correction at once and frees that nibble's record.
  task automatic test_scan_step_soft_reset_held_tag();
    /*verilator no_inline_task*/
    int length = NumSlots;
    bcr_source_on = 1'b1;
    configure_scan(128, length, length - 56);
    start_run();

    send_step_at(16'h0101, 1, 0, 40);
    send_step_at(16'h0202, 2, 0, 40);
    send_step_at(16'h0303, 3, 0, 40);
    send_fast(OpcSreset);
    wait_orbit(5, 12);
    if (held_waits != 0) fail("an orbit start with a soft reset waited for a held tag");

    check_first_orbit(2, 1, 1);
    check_first_orbit(3, 2, 1);
    check_first_orbit(4, 3, 1);
    check_record_order('{4});
    check_scan_record(4, ScanFlag | 16'h0303);
    check_scan_counters();
  endtask

  // Steps open nibbles 2 and 3 at the two orbit starts after a boundary, the run stops at the third,
  // and a run start with a step at the fourth would open the tag of nibble 0, still in correction.
  // Both wait, and the first nibble of the new run takes the step's number.
  task automatic test_scan_step_run_start_held_tag();
    /*verilator no_inline_task*/
    int length = NumSlots;
    bcr_source_on = 1'b1;
    configure_scan(128, length, length - 56);
    start_run();

    send_step_at(16'h0111, 1, 0, 40);
    send_step_at(16'h0222, 2, 0, 40);
    wait_orbit(3, 0);
    reg_write(RegControl, 0);
    do @(model_stepped); while (cur.run);
    send_step_at(16'h0333, 0, -1, 40);
    reg_write(RegControl, 1);
    wait_nibble(4, 16, "run start with a step on a held tag");
    $display("tb_ctrl: nibble 4 opens at orbit %0d after %0d waits", cur.orbit, held_waits);
    if (held_waits == 0) fail("no orbit start waited for the tag of nibble 0");
    wait_orbit(5, 12);

    check_first_orbit(2, 1, 1);
    check_first_orbit(3, 2, 1);
    check_record_order('{0, 4});
    check_scan_record(0, ScanFlag);
    check_scan_record(4, ScanFlag | 16'h0333);
    check_scan_counters();
  endtask

  // A jump to bunch 0 in the last orbit of a nibble makes the next orbit start follow a marked
  // crossing, so the pending step waits for the boundary one orbit later and abandons the nibble.
  task automatic test_scan_step_after_jump();
    /*verilator no_inline_task*/
    int last_orbit = (1 << ScanSize) - 1;
    bcr_source_on = 1'b1;
    configure_scan(0, ScanLength, 0);
    start_run();

    wait_orbit(1, last_orbit - 1, 2);
    bcr_perm_delta = -5;
    send_step_at(16'h0A1A, 1, last_orbit, 40);
    do @(model_stepped); while (!(cur.nibble == 1 && cur.index == last_orbit + 1));
    @(model_stepped);
    check_value("bunch after the jump", dut.ctx_bus.ctx.bunch, 0);
    if (!dut.ctx_bus.ctx.nib_bad) fail("orbit after the jump not marked");
    check_value("model jumps", exp_ev[EvBcrJump], 1);
    wait_orbit(3, 4);

    check_first_orbit(1, 0, 1 << ScanSize);
    check_first_orbit(2, 1, (1 << ScanSize) + 1);
    check_record_order('{0, 2});
    check_scan_record(0, ScanFlag);
    check_scan_record(2, ScanFlag | 16'h0A1A);
    check_scan_counters();
    check_bcr_counters();
  endtask

  task automatic test_scan_step_soft_reset();
    /*verilator no_inline_task*/
    int last_orbit = (1 << ScanSize) - 1;
    bcr_source_on = 1'b1;
    configure_scan();
    start_run();

    // step, then soft reset in the same orbit
    send_step_at(16'h0A0A, 0, 3, 40);
    send_fast(OpcSreset);

    // soft reset, then step on the last crossing before the orbit start
    wait_orbit(2, 8);
    send_fast(OpcSreset);
    send_step_at(16'h0B0B, 2, 8, ScanLength - 1);

    // soft reset alone
    wait_orbit(4, 8);
    send_fast(OpcSreset);

    // both pending at a boundary
    wait_orbit(6, 0);
    send_step_at(16'h0C0C, 6, last_orbit, 40);
    send_fast(OpcSreset);
    wait_orbit(7, 2);
    read_expect(RegScanStatus, ScanFlag | 16'h0C0C, "SCAN_STATUS after a soft reset with a step");
    wait_orbit(8, 4);

    check_first_orbit(1, 0, 4);
    check_first_orbit(3, 2, 9);
    check_first_orbit(5, 4, 9);
    check_first_orbit(7, 6, 1 << ScanSize);
    check_record_order('{1, 3, 5, 7});
    check_scan_record(1, ScanFlag | 16'h0A0A);
    check_scan_record(3, ScanFlag | 16'h0B0B);
    check_scan_record(5, ScanFlag);
    check_scan_record(7, ScanFlag | 16'h0C0C);
    check_scan_counters();
  endtask

  task automatic test_scan_step_run_stop();
    /*verilator no_inline_task*/
    int last_orbit = (1 << ScanSize) - 1;
    int openings;
    bcr_source_on = 1'b1;
    configure_scan();
    start_run();

    // step and run disable in an ordinary orbit
    wait_orbit(1, 0);
    send_step_at(16'h0D0D, 1, 5, 31);
    reg_write(RegControl, 0);
    openings = exp_ev[EvNibOpen];
    do @(model_stepped); while (cur.run);
    check_value("model orbit index where the run stopped", cur.index, 6);
    read_expect(RegScanStatus, ScanFlag | 16'h0D0D, "SCAN_STATUS after a stop with a step");

    // a run start clears the step number
    reg_write(RegControl, 1);
    do @(model_stepped); while (!cur.run);

    // step and run disable pending at a boundary
    wait_orbit(3, 0);
    send_step_at(16'h0E0E, 3, last_orbit, 31);
    reg_write(RegControl, 0);
    do @(model_stepped); while (cur.run);
    check_value("model orbit index where the run stopped", cur.index, 1 << ScanSize);
    wait_crossings(2 * ScanLength);
    read_expect(RegScanStatus, ScanFlag | 16'h0E0E, "SCAN_STATUS after a stop at a boundary");

    // step and run start at one orbit start
    send_step_at(16'h0F0F, 0, -1, 31);
    reg_write(RegControl, 1);
    do @(model_stepped); while (!cur.run);
    wait_orbit(5, 4);

    check_value("model nibble openings since the stop", exp_ev[EvNibOpen], openings + 4);
    check_record_order('{0, 2, 4});
    check_no_record(1);
    check_no_record(3);
    check_scan_record(0, ScanFlag);
    check_scan_record(2, ScanFlag);
    check_scan_record(4, ScanFlag | 16'h0F0F);
    check_scan_counters();
  endtask

  // Steps that act outside a run are counted: before the first run alone, with a soft reset and as
  // the later of two in one orbit, with a run stop and between runs. A step dropped with scan mode
  // and steps acting with a run start or in a run are not.
  task automatic test_step_outside_run_counted();
    /*verilator no_inline_task*/
    bcr_source_on = 1'b1;
    configure_scan();

    // before the first run
    send_step_at(16'h1101, 0, -1, 31);
    wait_crossings(ScanLength);
    read_expect(RegScanStatus, ScanFlag | 16'h1101, "SCAN_STATUS after a step before the first run");
    send_step_at(16'h1102, 0, -1, 31);
    send_fast(OpcSreset);
    wait_crossings(ScanLength);
    read_expect(RegScanStatus, ScanFlag | 16'h1102, "SCAN_STATUS after a step with a soft reset");
    send_step_at(16'h1103, 0, -1, 31);
    send_step_at(16'h1104, 0, -1, 71);
    wait_crossings(ScanLength);
    read_expect(RegScanStatus, ScanFlag | 16'h1104, "SCAN_STATUS after two steps in one orbit");
    check_value("model steps counted before the first run", exp_rfc[RfcStepIgnored], 3);
    check_rf_counter(RfcStepIgnored, 3);

    // a pending step dropped with scan mode, then a step with scan mode off
    reg_write(RegNibbleSize, NibbleSizeMin);
    send_step_at(16'h1105, 0, -1, 31);
    reg_write(RegScanControl, 0);
    wait_crossings(ScanLength);
    read_expect(RegScanStatus, 16'h1104, "SCAN_STATUS after a pending step was dropped");
    send_step(16'h1106);
    reg_write(RegScanControl, 1);
    reg_write(RegNibbleSize, ScanSize);
    read_expect(RegScanStatus, ScanFlag | 16'h1104, "SCAN_STATUS with scan mode on again");
    check_value("model steps counted with scan mode off", exp_rfc[RfcStepIgnored], 4);
    check_rf_counter(RfcStepIgnored, 4);

    // with the run start, and in the run
    send_step_at(16'h1107, 0, -1, 31);
    reg_write(RegControl, 1);
    do @(model_stepped); while (!cur.run);
    check_value("model nibble at the run start", cur.nibble, 0);
    send_step_at(16'h1108, 1, 3, 40);
    wait_orbit(2, 2);
    check_value("model steps counted in the run", exp_rfc[RfcStepIgnored], 4);
    check_rf_counter(RfcStepIgnored, 4);

    // with the run stop, then between runs
    send_step_at(16'h1109, 3, 4, 31);
    reg_write(RegControl, 0);
    do @(model_stepped); while (cur.run);
    wait_crossings(ScanLength);
    read_expect(RegScanStatus, ScanFlag | 16'h1109, "SCAN_STATUS after a step with the run stop");
    send_step_at(16'h110A, 0, -1, 31);
    wait_crossings(ScanLength);
    read_expect(RegScanStatus, ScanFlag | 16'h110A, "SCAN_STATUS after a step between runs");
    check_value("model steps counted after the run", exp_rfc[RfcStepIgnored], 6);
    check_rf_counter(RfcStepIgnored, 6);

    // a run start alone clears the number
    reg_write(RegControl, 1);
    do @(model_stepped); while (!cur.run);
    wait_orbit(5, 4);

    check_record_order('{0, 2, 4});
    check_no_record(1);
    check_no_record(3);
    check_scan_record(0, ScanFlag | 16'h1107);
    check_scan_record(2, ScanFlag | 16'h1108);
    check_scan_record(4, ScanFlag);
    check_scan_counters();
  endtask

  task automatic test_scan_registers();
    /*verilator no_inline_task*/
    int base;
    read_expect(RegScanControl, 0, "SCAN_CONTROL after reset");
    read_expect(RegScanStatus, 0, "SCAN_STATUS after reset");

    // n below 8 only in scan mode, refused in either order
    reg_write(RegNibbleSize, NibbleSizeScanMin);
    read_expect(RegNibbleSize, NibbleSizeMin, "NIBBLE_SIZE after a write of 4 with scan mode off");
    reg_write(RegScanControl, 32'hFFFF_FFFF);
    read_expect(RegScanControl, 1, "SCAN_CONTROL");
    read_expect(RegScanStatus, ScanFlag, "SCAN_STATUS in scan mode");
    reg_write(RegNibbleSize, NibbleSizeScanMin);
    read_expect(RegNibbleSize, NibbleSizeScanMin, "NIBBLE_SIZE in scan mode");
    reg_write(RegNibbleSize, NibbleSizeScanMin - 1);
    reg_write(RegNibbleSize, NibbleSizeMax + 1);
    read_expect(RegNibbleSize, NibbleSizeScanMin, "NIBBLE_SIZE after writes of 3 and 13");
    reg_write(RegScanControl, 0);
    read_expect(RegScanControl, 1, "SCAN_CONTROL cleared with n = 4");
    reg_write(RegNibbleSize, NibbleSizeMin - 1);
    reg_write(RegScanControl, 32'hFFFF_FFFE);
    read_expect(RegScanControl, 1, "SCAN_CONTROL cleared with n = 7");
    reg_write(RegNibbleSize, NibbleSizeMin);
    reg_write(RegScanControl, 0);
    read_expect(RegScanControl, 0, "SCAN_CONTROL cleared with n = 8");
    reg_write(RegNibbleSize, NibbleSizeMin - 1);
    read_expect(RegNibbleSize, NibbleSizeMin, "NIBBLE_SIZE after a write of 7 with scan mode off");
    check_value("model refused writes", exp_rfc[RfcWriteRefused], 6);
    check_rf_counter(RfcWriteRefused, exp_rfc[RfcWriteRefused]);
    read_expect(RegScanStatus, 0, "SCAN_STATUS with scan mode off");

    // read-only status, unused counters
    reg_write(RegScanStatus, 32'hFFFF_FFFF);
    check_rf_counter(RfcBadAddr, 1);
    for (int i = RfcStepIgnored + 1; i < 16; i++) check_rf_counter(i, 0);
    for (int i = NumEvCodes; i < 64; i++) check_em_counter(i, 0);

    // steps with scan mode off are counted and do nothing
    send_step(16'h1234);
    send_step(16'hFFFF);
    check_value("model ignored steps", exp_rfc[RfcStepIgnored], 2);
    check_rf_counter(RfcStepIgnored, 2);
    read_expect(RegScanStatus, 0, "SCAN_STATUS after steps with scan mode off");

    // a run with scan mode off ignores steps and flushes, and its records carry a zero scan word
    bcr_source_on = 1'b1;
    configure_run(MinOrbit, NibbleSizeMin, 60);
    start_run();
    send_step_at(16'h1111, 0, 8, 31);
    send_step_at(16'h2222, 0, 9, 31, StepBadParity);
    wait_orbit(1, 4);
    reg_write(RegControl, 0);
    wait_idle();
    check_record_order('{0});
    check_scan_record(0, 0);
    check_value("model ignored steps in the run", exp_rfc[RfcStepIgnored], 1);
    check_value("model scan openings with scan mode off", exp_ev[EvScanOpen], 0);
    check_scan_counters();

    // outside a run a step sets the number, a flush sets the flag, the next step clears it
    reg_write(RegScanControl, 1);
    send_step(16'h2345);
    wait_crossings(NumSlots);
    read_expect(RegScanStatus, ScanFlag | 16'h2345, "SCAN_STATUS after a step outside a run");
    send_step(16'h4444, StepBadParity);
    wait_crossings(NumSlots);
    read_expect(RegScanStatus, ScanFlag | ScanUncertain | 16'h2345, "SCAN_STATUS after a flush outside a run");
    send_step(16'h3456);
    wait_crossings(NumSlots);
    read_expect(RegScanStatus, ScanFlag | 16'h3456, "SCAN_STATUS after a good step");

    // the flag is cleared while scan mode is off
    send_step(16'h5678, StepBadPad);
    wait_crossings(NumSlots);
    read_expect(RegScanStatus, ScanFlag | ScanUncertain | 16'h3456, "SCAN_STATUS after a bad pad");
    reg_write(RegScanControl, 0);
    reg_write(RegScanControl, 1);
    read_expect(RegScanStatus, ScanFlag | 16'h3456, "SCAN_STATUS after scan mode off and on");
    check_value("model flushed frames", exp_rfc[RfcCmdParity], 3);
    check_scan_counters();

    // in a run, where the run start clears the number
    configure_scan();
    reg_write(RegClear, 1);
    start_run();
    read_expect(RegScanStatus, ScanFlag, "SCAN_STATUS in the first nibble");
    reg_write(RegScanControl, 0);
    read_expect(RegScanControl, 1, "SCAN_CONTROL after a write in a run");
    check_rf_counter(RfcWriteRefused, exp_rfc[RfcWriteRefused]);
    base = cur.nibble;
    send_step_at(16'h5555, base, 7, 40, StepBadMarker);
    send_step_at(16'h6666, base, 7, 150, StepGood);
    wait_orbit(base + 1, 2);
    read_expect(RegScanStatus, ScanFlag | 16'h6666, "SCAN_STATUS after a good step");
    wait_orbit(base + 1, 5, 10);
    frame_unknown_opcode();
    wait_orbit(base + 2, 2);
    read_expect(RegScanStatus, ScanFlag | ScanUncertain | 16'h6666, "SCAN_STATUS after a flush in a run");
    check_value("model step-uncertain events", exp_ev[EvStepUncertain], 2);
    check_value("model scan openings since the clear", exp_ev[EvScanOpen], 2);
    check_scan_counters();

    // hardware reset clears scan mode and the step number
    cmd_queue.delete();
    bits_queued = bits_sent;
    bcr_source_on = 1'b0;
    checking = 1'b0;
    hardware_reset(3);
    checking = 1'b1;
    wait_crossings(IdleGuard + 2);
    read_expect(RegScanControl, 0, "SCAN_CONTROL after hardware reset");
    read_expect(RegScanStatus, 0, "SCAN_STATUS after hardware reset");
    check_rf_counter(RfcStepIgnored, 0);
  endtask

  task automatic frame_unknown_opcode();
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    frame_fast(8'h81, bits);
    send_bits(bits, last);
    wait_crossings(IdleGuard + 2);
  endtask

  task automatic test_scan_step_uncertain();
    /*verilator no_inline_task*/
    int last_orbit = (1 << ScanSize) - 1;
    bcr_source_on = 1'b1;
    configure_scan();
    start_run();
    send_step_at(16'h0100, 0, 4, 40);

    // bad parity, cleared by a step two nibbles later
    send_step_at(16'h0200, 1, 5, 40, StepBadParity);
    wait_orbit(2, 3);
    read_expect(RegScanStatus, ScanFlag | ScanUncertain | 16'h0100, "SCAN_STATUS after a bad parity");
    send_step_at(16'h0301, 3, 5, 40);

    // bad marker
    send_step_at(16'h0400, 5, 5, 40, StepBadMarker);
    send_step_at(16'h0500, 6, 5, 40);

    // flushes on the last crossing of a nibble and on the first of the next, and a step on the last
    // crossing before a boundary
    send_step_at(16'h0501, 8, last_orbit, ScanLength - 1, StepBadParity);
    send_step_at(16'h0600, 10, last_orbit, ScanLength - 1);
    send_step_into(16'h0601, 12, StepBadParity);
    wait_orbit(13, 4);

    check_record_order('{1, 2, 4, 5, 7, 8, 9, 11, 12});
    check_scan_record(1, ScanFlag | ScanUncertain | 16'h0100);
    check_scan_record(2, ScanFlag | ScanUncertain | 16'h0100);
    check_scan_record(4, ScanFlag | 16'h0301);
    check_scan_record(5, ScanFlag | ScanUncertain | 16'h0301);
    check_scan_record(7, ScanFlag | 16'h0500);
    check_scan_record(8, ScanFlag | ScanUncertain | 16'h0500);
    check_scan_record(9, ScanFlag | ScanUncertain | 16'h0500);
    check_scan_record(11, ScanFlag | 16'h0600);
    check_scan_record(12, ScanFlag | ScanUncertain | 16'h0600);
    check_value("model step-uncertain events", exp_ev[EvStepUncertain], 4);
    check_scan_counters();
    check_rf_counter(RfcCmdGuard, exp_rfc[RfcCmdGuard]);
  endtask

  // SEQUENCER UPSETS
  localparam int SeqRegisters = 9;
  logic [127:0] flip_value;
  int flip_register;
  int flip_copy;
  event flip_force_request;
  event flip_release_request;

  always @(flip_force_request) begin
    case (flip_register)
      0: `TB_FORCE_COPY(dut.u_orbit_seq, g_count, flip_copy)
      1: `TB_FORCE_COPY(dut.u_orbit_seq.u_phase, g_copy, flip_copy)
      2: `TB_FORCE_COPY(dut.u_orbit_seq.u_phase.u_relock, g_copy, flip_copy)
      3: `TB_FORCE_COPY(dut.u_orbit_seq.u_geom, g_copy, flip_copy)
      4: `TB_FORCE_COPY(dut.u_orbit_seq.u_mod, g_copy, flip_copy)
      5: `TB_FORCE_COPY(dut.u_orbit_seq.u_plan, g_copy, flip_copy)
      6: `TB_FORCE_COPY(dut.u_orbit_seq.u_pend, g_copy, flip_copy)
      7: `TB_FORCE_COPY(dut.u_orbit_seq.u_check, g_copy, flip_copy)
      default: `TB_FORCE_COPY(dut.u_orbit_seq.u_slot_valid, g_copy, flip_copy)
    endcase
  end

  always @(flip_release_request) begin
    case (flip_register)
      0: `TB_RELEASE_COPY(dut.u_orbit_seq, g_count, flip_copy)
      1: `TB_RELEASE_COPY(dut.u_orbit_seq.u_phase, g_copy, flip_copy)
      2: `TB_RELEASE_COPY(dut.u_orbit_seq.u_phase.u_relock, g_copy, flip_copy)
      3: `TB_RELEASE_COPY(dut.u_orbit_seq.u_geom, g_copy, flip_copy)
      4: `TB_RELEASE_COPY(dut.u_orbit_seq.u_mod, g_copy, flip_copy)
      5: `TB_RELEASE_COPY(dut.u_orbit_seq.u_plan, g_copy, flip_copy)
      6: `TB_RELEASE_COPY(dut.u_orbit_seq.u_pend, g_copy, flip_copy)
      7: `TB_RELEASE_COPY(dut.u_orbit_seq.u_check, g_copy, flip_copy)
      default: `TB_RELEASE_COPY(dut.u_orbit_seq.u_slot_valid, g_copy, flip_copy)
    endcase
  end

  // Inverted for one cycle, from this negedge to the next
  task automatic flip_seq_copy(int register, int copy);
    /*verilator no_inline_task*/
    flip_register = register;
    flip_copy = copy;
    ->flip_force_request;
    @(negedge clk);
    ->flip_release_request;
  endtask

  // Every copy of every triplicated sequencer register is inverted for one cycle in every phase,
  // across an orbit start, a nibble boundary, a pending ECR and a late BCR
  task automatic test_seq_upset_outvoted();
    int last_orbit;
    int flips = 0;
    bcr_source_on = 1'b1;
    configure_run(MinOrbit, 8, 10);
    last_orbit = nibble_orbits() - 1;
    plan_bcr(1, 0, 1);
    start_run();

    do @(model_stepped); while (!(cur.nibble == 0 && cur.index == last_orbit - 1 && cur.bunch == 30));
    send_fast(OpcEcr);
    for (int step = 0; step < 3 * SeqRegisters * NumPhases; step++) begin
      int register = step % SeqRegisters;
      int phase = (step / SeqRegisters) % NumPhases;
      int copy = (step + step / (SeqRegisters * NumPhases)) % 3;
      @(negedge clk);
      while (dut.ctx_bus.phase != 4'(phase)) @(negedge clk);
      flip_seq_copy(register, copy);
      flips++;
    end
    $display("tb_ctrl: %0d single-copy flips, model at nibble %0d orbit index %0d", flips, cur.nibble,
             cur.index);
    do @(model_stepped); while (!(cur.nibble == 1 && cur.index == 4));
    check_value("model late", exp_ev[EvBcrLate], 1);
    check_bcr_counters();
    check_em_counter(EvStrobe, 0);
  endtask

  // ONE-CYCLE RESET IN A READ-BACK
  // rst_n falls the given number of cycles after rdbk_oe rises and is low for exactly one cycle
  task automatic test_rdbk_one_cycle_reset(int offset);
    /*verilator no_inline_task*/
    bit bits[$];
    int last;
    int unsigned status;

    // state that the reset must clear
    reg_write(RegOrbitLen, 120);
    read_expect(RegOrbitLen, 120, "ORBIT_LEN before the reset");
    read_expect(RegId + 'h3FF, 0, "unmapped address before the reset");
    check_rf_counter(RfcBadAddr, 1);

    frame_read(ChipA, RegId, bits);
    while (crossing < last_read_crossing + 40) @(strobe_event);
    send_bits(bits, last);
    do begin
      @(posedge clk);
      #0.1;
    end while (rdbk_oe_a !== 1'b1 && crossing <= last + 4);
    if (rdbk_oe_a !== 1'b1) fail("read-back of ID did not start");
    repeat (offset) @(posedge clk);
    if (rdbk_oe_a !== 1'b1) fail($sformatf("rdbk_oe low %0d cycles into the read-back", offset));

    // one low cycle
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    #0.1;
    if (rdbk_oe_a !== 1'b0 || rdbk_out_a !== 1'b0 || tvalid_a !== 1'b0 || tlast_a !== 1'b0) begin
      fail($sformatf("outputs after the low rst_n: rdbk_oe %b rdbk_out %b tvalid %b tlast %b", rdbk_oe_a,
                     rdbk_out_a, tvalid_a, tlast_a));
    end
    @(posedge clk);
    #0.1;
    if (rdbk_oe_a !== 1'b0 || rdbk_out_a !== 1'b0 || tvalid_a !== 1'b0 || tlast_a !== 1'b0) begin
      fail($sformatf("outputs in the cycle after rst_n rose: rdbk_oe %b rdbk_out %b tvalid %b tlast %b",
                     rdbk_oe_a, rdbk_out_a, tvalid_a, tlast_a));
    end

    // the cut read-back stays off
    while (crossing <= last + 40) @(strobe_event);
    check_no_readback(last + 5, last + 40, "read-back cut by the reset");
    last_read_crossing = last;
    if (!model_started) fail("no crossing after the one-cycle reset");

    // the block answers again, from reset values
    wait_crossings(IdleGuard + 2);
    read_expect(RegId, IdValue, "ID after the one-cycle reset");
    read_expect(RegOrbitLen, NumSlots, "ORBIT_LEN after the one-cycle reset");
    read_status(status);
    check_value("STATUS after the one-cycle reset", status, 32'h5);
    check_rf_counter(RfcBadAddr, 0);
    check_rf_counter(RfcCmdGuard, exp_rfc[RfcCmdGuard]);
    check_rf_counter(RfcReadBusy, 0);
  endtask

  // TWO MARKED ORBIT STARTS IN ONE NIBBLE
  // BCR frame whose last bit falls in the given crossing of the model
  task automatic send_bcr_at(int nibble, int index, int last_bunch);
    /*verilator no_inline_task*/
    do @(model_stepped); while (!(cur.nibble == nibble && cur.index == index && cur.bunch == last_bunch - 7));
    if (cmd_queue.size() != 0) fail("testbench: command line busy at a timed BCR");
    for (int i = 7; i >= 0; i--) cmd_queue.push_back(OpcBcr[i]);
    bits_queued += 8;
  endtask

  // With bc_offset 0 a jump adopted at bunch 74 makes the next crossing an orbit start. Nibble 1 takes
  // such a jump in its last orbit and again in the orbit that this adds, so it lasts N + 2 orbits. Each
  // jump follows an early BCR at bunch 60 of the same orbit.
  task automatic test_bcr_jump_twice_at_nibble_end();
    /*verilator no_inline_task*/
    int size = 4;
    int last_orbit = (1 << size) - 1;
    int early_bunch = MinOrbit - 1 - 19;
    int jump_bunch = MinOrbit - 1 - 5;
    int unsigned geometry = {8'd0, 4'd0, 4'(size), 3'd0, 13'(MinOrbit)};
    int unsigned scan_word = ScanFlag;
    bcr_source_on = 1'b1;
    reg_write(RegScanControl, 1);
    configure_run(MinOrbit, size, 0);
    plan_bcr(1, last_orbit, -5);
    plan_bcr(1, last_orbit + 1, -5);
    start_run();

    for (int extra = 0; extra < 2; extra++) begin
      send_bcr_at(1, last_orbit + extra, early_bunch);
      do @(model_stepped); while (!(cur.index == last_orbit + extra && cur.bunch == jump_bunch));
      @(model_stepped);
      check_value($sformatf("model bunch after jump %0d", extra + 1), cur.bunch, 0);
      check_value($sformatf("model nibble after jump %0d", extra + 1), cur.nibble, 1);
      check_value($sformatf("model orbit index after jump %0d", extra + 1), cur.index, last_orbit + extra + 1);
      @(model_stepped);
      check_value($sformatf("bunch after jump %0d", extra + 1), dut.ctx_bus.ctx.bunch, 0);
      if (dut.ctx_bus.ctx.restart) fail($sformatf("orbit start after jump %0d restarts", extra + 1));
    end
    check_value("model jumps", exp_ev[EvBcrJump], 2);
    check_value("model early", exp_ev[EvBcrEarly], 4);

    // nibble 2 opens clean after N + 2 orbits
    do @(model_stepped); while (!(cur.nibble == 2 && cur.index == 0 && cur.bunch == 1));
    if (dut.ctx_bus.ctx.nib_bad) fail("nibble after the jumps marked");
    check_first_orbit(2, 1, (1 << size) + 2);
    do @(model_stepped); while (!(cur.nibble == 2 && cur.index == 2));
    check_bcr_counters();
    check_em_counter(EvStrobe, 0);

    // records of nibbles 0 to 2
    wait_orbit(3, 6);
    check_record_order('{0, 1, 2});
    for (int nibble = 0; nibble <= 2; nibble++) begin
      if (!rec_map.exists(nibble)) continue;
      $display("tb_ctrl: record of nibble %0d, first orbit %0d, valid groups 0x%08h, map 0x%08h 0x%08h", nibble,
               rec_first_orbit[nibble], rec_valid_groups[nibble], rec_map[nibble][0], rec_map[nibble][1]);
      check_header(nibble, open_orbit[nibble], 0);
      check_value($sformatf("nibble %0d geometry", nibble), rec_geometry[nibble], geometry);
      check_value($sformatf("nibble %0d scan word", nibble), rec_scan[nibble], scan_word);
    end
    if (rec_map.exists(1)) begin
      check_value("nibble 1 map word 7", rec_map[1][0], 32'h0000_9404);
      check_value("nibble 1 jump position", rec_map[1][1], {20'(last_orbit), 12'(jump_bunch)});
      check_value("nibble 1 valid groups", rec_valid_groups[1], 0);
    end
    if (rec_map.exists(2)) begin
      check_map(2, 0, scan_word);
      if (rec_valid_groups[2] == 0) fail("no valid group in the nibble after the jumps");
    end
  endtask

  // MAIN
  initial begin
    model_reset();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_map_reset_rw";
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("SCAN_NIBBLE=%d", scan_nibble) &&
        (scan_nibble < NibbleSizeScanMin || scan_nibble >= NibbleSizeMin)) begin
      fail($sformatf("+SCAN_NIBBLE=%0d is outside the scan-only sizes %0d to %0d", scan_nibble,
                     NibbleSizeScanMin, NibbleSizeMin - 1));
      scan_nibble = 0;
    end
    $display("tb_ctrl: test %s, NUM_SLOTS %0d", test_name, NumSlots);
`ifndef TB_CTRL_PEER
    if (test_name == "read_back_to_back") fail("the read-back test needs the second chip (TB_CTRL_PEER)");
`endif
    start_up();

    case (test_name)
      "reg_map_reset_rw": test_reg_map_reset_rw();
      "cfg_write_refused_busy": test_cfg_write_refused_busy();
      "run_refused_short_orbit": test_run_refused_short_orbit();
      "read_back_to_back": test_read_back_to_back();
      "bcr_early_late_missing": test_bcr_early_late_missing();
      "bcr_adoption_after_restart": test_bcr_adoption_after_restart();
      "strobe_shift_relock": test_strobe_shift_relock();
      "cfg_upset_outvoted": test_cfg_upset_outvoted();
      "reset_mid_traffic": test_reset_mid_traffic();
      "coef_clear_after_reset": test_coef_clear_after_reset();
      "orbit_start_commands": test_orbit_start_commands();
      "bcr_jump_at_nibble_end": test_bcr_jump_at_nibble_end();
      "seq_upset_outvoted": test_seq_upset_outvoted();
      "strobe_slip_at_nibble_end": test_strobe_slip_at_nibble_end();
      "nibble_start_held_tag_ctrl": test_nibble_start_held_tag();
      "held_tag_reopened_ctrl": test_held_tag_reopened_by_boundary();
      "aux_events_map_ctrl": test_aux_events_map();
      "scan_step_positions_ctrl": test_scan_step_positions();
      "scan_steps_back_to_back_ctrl": test_scan_steps_back_to_back();
      "scan_step_soft_reset_ctrl": test_scan_step_soft_reset();
      "scan_step_run_stop_ctrl": test_scan_step_run_stop();
      "scan_registers_ctrl": test_scan_registers();
      "scan_step_uncertain_ctrl": test_scan_step_uncertain();
      "scan_step_after_jump_ctrl": test_scan_step_after_jump();
      "scan_step_run_start_held_tag_ctrl": test_scan_step_run_start_held_tag();
      "scan_step_soft_reset_held_tag_ctrl": test_scan_step_soft_reset_held_tag();
      "step_outside_run_counted_ctrl": test_step_outside_run_counted();
      "rdbk_one_cycle_reset_5": test_rdbk_one_cycle_reset(5);
      "rdbk_one_cycle_reset_17": test_rdbk_one_cycle_reset(17);
      "bcr_jump_twice_at_nibble_end": test_bcr_jump_twice_at_nibble_end();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_crossings(4);
    finish_test();
  end

endmodule
