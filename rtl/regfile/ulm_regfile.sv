// Register map, triplicated configuration and the coefficient store.
module ulm_regfile (
    input  logic clk,
    input  logic rst_n,
    ulm_reg_if.slave reg_bus,
    ulm_cfg_if.rf cfg,
    ulm_coef_if.store coef_mu,
    ulm_coef_if.store coef_ag,
    ulm_stat_if.rf stat,
    ulm_bist_if.ram bist
);

  assign reg_bus.rvalid = 1'b0;
  assign reg_bus.rdata = '0;
  assign cfg.cfg = '0;
  assign cfg.ctrl = '0;
  assign coef_mu.ack = 1'b0;
  assign coef_mu.rdata = '0;
  assign coef_mu.disagree = 1'b0;
  assign coef_ag.ack = 1'b0;
  assign coef_ag.rdata = '0;
  assign coef_ag.disagree = 1'b0;
  assign stat.cnt_addr = '0;
  assign bist.fail = '0;

endmodule
