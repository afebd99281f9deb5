`include "ulm_fault_paths.svh"

module tb_top;
  timeunit 1ns; timeprecision 1ps;

  import ulm_env_pkg::*;

  // CLOCK AND PORTS
  logic clk;
  logic rst_n;
  logic bx_strobe;
  logic [4:0] chip_id;
  logic cmd_in;
  logic rdbk_out;
  logic rdbk_oe;
  logic [TB_PORTS-1:0][TB_HIT_W-1:0] port_hits;
  logic [TB_PORTS-1:0][TB_TAG_W-1:0] port_tag;
  logic [TB_PORTS-1:0] port_parity;
  logic [31:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;

  initial begin
    clk = 1'b0;
    forever #1.0415 clk = ~clk;
  end

  ulm_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bx_strobe    (bx_strobe),
      .chip_id      (chip_id),
      .cmd_in       (cmd_in),
      .rdbk_out     (rdbk_out),
      .rdbk_oe      (rdbk_oe),
      .port_hits    (port_hits),
      .port_tag     (port_tag),
      .port_parity  (port_parity),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  // ENVIRONMENT
  ulm_cfg cfg;
  ulm_env env;
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_cycles;
  longint unsigned cycles;
  int unsigned test_errors;
  bit env_ready;
  bit seeded;

  `include "tb_upset.svh"

  // Every edge: sample the outputs of the cycle that ends, then drive the next one
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!seeded) begin
      void'($urandom(seed));
      seeded <= 1'b1;
    end
    if (env_ready) begin
      if (rst_n) begin
        if (env.sink.take(env.cycle, m_axis_tvalid === 1'b1, m_axis_tready, m_axis_tdata, m_axis_tlast === 1'b1)) begin
          if (upset_active) upset_take_record();
          else env.record_taken();
        end
        if (!upset_active) sample_readout();
      end
      env.tick(rdbk_oe === 1'b1 && !upset_active, rdbk_out === 1'b1 && !upset_active);
      bx_strobe <= env.strobe;
      if (env.drive) begin
        cmd_in <= env.cmd_bit;
        for (int p = 0; p < TB_PORTS; p++) begin
          port_hits[p] <= env.digitizer.drive_hits[p];
          port_tag[p] <= env.digitizer.drive_tag[p];
          port_parity[p] <= env.digitizer.drive_parity[p];
        end
      end
      m_axis_tready <= env.sink.next_ready();
    end
  end

  // READOUT MONITOR
  function automatic bit [1:0] ecc_code(logic [1:0] status);
    case (status)
      ulm_pkg::ECC_OK: return ECC_OK;
      ulm_pkg::ECC_CORR: return ECC_CORR;
      ulm_pkg::ECC_UNCORR: return ECC_UNCORR;
      default: return ECC_POISON;
    endcase
  endfunction

  // The readout monitor watches the unit boundary inside the block, which a netlist does not keep.
  function automatic void sample_readout();
`ifndef ULM_NETLIST
    if (dut.rdo.start === 1'b1) env.readout.start(2'(dut.rdo.tag), 8'(dut.rdo.port_flags), dut.rdo.nib_bad === 1'b1);
    if (dut.rdo.valid === 1'b1) begin
      env.readout.word(int'(dut.rdo.bunch), int'(dut.rdo.port), 120'(dut.rdo.word), ecc_code(2'(dut.rdo.ecc)));
      env.coverage.sample_ecc(int'(ecc_code(2'(dut.rdo.ecc))));
    end
    if (dut.rdo.done === 1'b1) env.readout.done();
`endif
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    if (watchdog_cycles != 0 && cycles > watchdog_cycles) begin
      $display("RESULT: FAIL %s (watchdog after %0d cycles, %0d errors)", test_name, cycles, errors() + 1);
      $fatal(1, "watchdog: test %s did not finish within %0d cycles", test_name, watchdog_cycles);
    end
  end

  `include "tb_steps.svh"
`ifdef ULM_NETLIST
  `include "tb_tests_netlist.svh"
`else
  `include "tb_faults.svh"
  `include "tb_flips.svh"
  `include "tb_tests.svh"
  `include "tb_tests_faults.svh"
  `include "tb_tests_exposures_mu.svh"
  `include "tb_tests_random.svh"
  `include "tb_tests_exposures_acc.svh"
  `include "tb_tests_exposures_ag.svh"
  `include "tb_tests_exposures_fmt.svh"
  `include "tb_tests_exposures_em.svh"
  `include "tb_tests_gaps.svh"
  `include "tb_tests_tags.svh"
  `include "tb_tests_aux.svh"
  `include "tb_tests_scan.svh"
  `include "tb_tests_bkg.svh"
  `include "tb_tests_tpl.svh"
  `include "tb_tests_tpl_faults.svh"
  `include "tb_tests_release.svh"
  `include "tb_tests_seq.svh"
  `include "tb_tests_reset.svh"
`endif

  function automatic int unsigned errors();
    return test_errors + (env == null ? 0 : env.total_errors());
  endfunction

  initial begin
    rst_n = 1'b0;
    chip_id = '0;
    bx_strobe = 1'b0;
    cmd_in = 1'b0;
    port_hits = '0;
    port_tag = '0;
    port_parity = '0;
    m_axis_tready = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "model_selftest";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
    void'($urandom(seed));
    cfg = new();
    env = new(cfg);
    $display("test %s seed %0d slots %0d", test_name, seed, TB_NUM_SLOTS);
    begin
      bit found = 0;
`ifndef ULM_NETLIST
      env_ready = 1;
      run_scan_test(test_name, found);
      if (!found) run_release_test(test_name, found);
      if (!found) run_seq_test(test_name, found);
      if (!found) run_reset_test(test_name, found);
`endif
      if (!found) run_test(test_name);
    end
    finish_test();
  end

  task automatic finish_test();
    /*verilator no_inline_task*/
    int unsigned total = errors();
    $display("records received %0d matched %0d expected %0d dropped %0d, readout words checked %0d mismatches %0d",
             env.scoreboard.received, env.scoreboard.matched, env.records_expected, env.nibbles_dropped,
             env.readout.words_checked, env.readout.mismatches);
    $display("refused as the model sees it: writes %0d, run enables %0d, self-tests %0d", env.writes_refused,
             env.runs_refused, env.selftests_refused);
    if (total == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
      return;
    end
    $display("RESULT: FAIL %s (%0d errors)", test_name, total);
    $fatal(1, "test %s failed", test_name);
  endtask

endmodule
