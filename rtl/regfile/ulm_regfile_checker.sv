// Concurrent assertions on the register file, bound from the testbench.
module ulm_regfile_checker
  import ulm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rd,
    input logic                       rvalid,
    input logic                       write_idle,
    input logic                       test_active,
    input logic                       coef_init,
    input logic                       mu_req,
    input logic     [COEF_ADDR_W-1:0] mu_addr,
    input logic                       mu_ack,
    input logic                       ag_req,
    input logic     [COEF_ADDR_W-1:0] ag_addr,
    input logic                       ag_ack,
    input ulm_cfg_t                   cfg,
    input logic                       run_enable,
    input logic                       selftest_start,
    input logic                       selftest_busy
);

  localparam int READ_LATENCY = 4;
  localparam int MAX_READ_LATENCY = 8;
  // A client read waits at most for one register access, one scrubber write-back and one read of the
  // other client, then takes two cycles. Register accesses are at least four cycles apart.
  localparam int MAX_COEF_WAIT = 5;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  logic [$clog2(READ_LATENCY+1)-1:0] since_reset;

  ulm_reset_age #(.LIMIT(READ_LATENCY)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // REGISTER BUS
  a_read_answered :
  assert property (rst_n && rd |-> ##[1:MAX_READ_LATENCY] rvalid);

  a_read_latency :
  assert property (rvalid |-> since_reset >= READ_LATENCY && $past(rd, READ_LATENCY));

  // COEFFICIENT HANDSHAKES
  a_mu_ack_after_req :
  assert property (mu_ack |-> mu_req);

  a_ag_ack_after_req :
  assert property (ag_ack |-> ag_req);

  a_mu_req_held :
  assert property (rst_n && mu_req && !mu_ack |=> mu_req && $stable(mu_addr));

  a_ag_req_held :
  assert property (rst_n && ag_req && !ag_ack |=> ag_req && $stable(ag_addr));

  a_mu_served :
  assert property (disable iff (!rst_n || test_active || coef_init) mu_req |-> ##[0:MAX_COEF_WAIT] mu_ack);

  a_ag_served :
  assert property (disable iff (!rst_n || test_active || coef_init) ag_req |-> ##[0:MAX_COEF_WAIT] ag_ack);

  // CONFIGURATION RANGES
  a_nibble_size_range :
  assert property (cfg.nibble_size >= NSIZE_W'(NSIZE_SCAN_MIN) &&
      cfg.nibble_size <= NSIZE_W'(NSIZE_MAX));

  a_short_nibble_in_scan :
  assert property (cfg.nibble_size < NSIZE_W'(NSIZE_MIN) |-> cfg.scan_mode);

  a_afterglow_k_range :
  assert property (cfg.afterglow_k <= K_W'(K_MAX));

  a_orbit_len_at_run :
  assert property (run_enable |->
      cfg.orbit_len >= LEN_W'(MIN_ORBIT) && cfg.orbit_len <= LEN_W'(NUM_SLOTS));

  // the template selection is writable in a run
  function automatic ulm_cfg_t frozen_part(input ulm_cfg_t c);
    ulm_cfg_t f;
    f = c;
    f.template_sel = '0;
    return f;
  endfunction

  a_config_frozen :
  assert property (rst_n && !write_idle |=> $stable(frozen_part(cfg)));

  // SELF-TEST GUARD
  a_selftest_start_idle :
  assert property (selftest_start |-> since_reset >= 1 && $past(write_idle));

  a_no_run_during_selftest :
  assert property (selftest_busy |-> !run_enable);

  // CLEAR AFTER RESET
  a_not_write_idle_while_clearing :
  assert property (coef_init |-> !write_idle);

  a_no_run_while_clearing :
  assert property (coef_init |-> !run_enable);

  a_no_selftest_while_clearing :
  assert property (coef_init |-> !selftest_start && !selftest_busy);

endmodule
