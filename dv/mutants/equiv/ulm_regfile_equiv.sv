// Register file with its interfaces opened up, and the inputs of both stand-ins compared as well.
module ulm_regfile_equiv
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  ulm_reg_if reg_bus ();
  ulm_cfg_if cfg ();
  ulm_coef_if coef_mu ();
  ulm_coef_if coef_ag ();
  ulm_stat_if stat ();
  ulm_bist_if #(.NUM_RAMS(3)) bist ();

  ulm_regfile dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .reg_bus(reg_bus),
      .cfg    (cfg),
      .coef_mu(coef_mu),
      .coef_ag(coef_ag),
      .stat   (stat),
      .bist   (bist)
  );

  // CONFIGURATION INPUTS
  logic config_we;
  logic [REG_ADDR_W-1:0] config_addr;
  logic [REG_DATA_W-1:0] config_wdata;
  logic config_run_we;
  logic config_run_wdata;

  assign config_we = dut.u_config.we;
  assign config_addr = dut.u_config.addr;
  assign config_wdata = dut.u_config.wdata;
  assign config_run_we = dut.u_config.run_we;
  assign config_run_wdata = dut.u_config.run_wdata;

  // COEFFICIENT STORE INPUTS
  logic coef_reg_we;
  logic coef_reg_re;
  logic [COEF_ADDR_W-1:0] coef_reg_addr;
  logic [REG_DATA_W-1:0] coef_reg_wdata;

  assign coef_reg_we = dut.u_coef.reg_we;
  assign coef_reg_re = dut.u_coef.reg_re;
  assign coef_reg_addr = dut.u_coef.reg_addr;
  assign coef_reg_wdata = dut.u_coef.reg_wdata;

endmodule
