// Per-nibble error maps, status counters and the RAM self-test sequencer.
module ulm_err_mgr (
    input  logic clk,
    input  logic rst_n,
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

  assign map.ack = 1'b0;
  assign map.map = '0;
  assign stat.em_selftest_busy = 1'b0;
  assign stat.em_selftest_done = 1'b0;
  assign stat.em_selftest_fail = '0;
  assign stat.cnt_data = '0;
  assign bist_prx.cmd = '0;
  assign bist_acc.cmd = '0;
  assign bist_fmt.cmd = '0;
  assign bist_rf.cmd = '0;

endmodule
