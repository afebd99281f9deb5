// Configuration and coefficient store without logic, whose outputs the proof makes shared inputs.
module ulm_regfile_config
  import ulm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      we,
    input  logic     [REG_ADDR_W-1:0] addr,
    input  logic     [REG_DATA_W-1:0] wdata,
    input  logic                      run_we,
    input  logic                      run_wdata,
    output ulm_cfg_t                  cfg,
    output logic                      run_enable,
    output logic                      mismatch,
    output logic     [REG_DATA_W-1:0] rdata
);
endmodule

module ulm_coef_store
  import ulm_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               reg_we,
    input  logic                               reg_re,
    input  logic             [COEF_ADDR_W-1:0] reg_addr,
    input  logic             [ REG_DATA_W-1:0] reg_wdata,
    output logic             [ REG_DATA_W-1:0] reg_rdata,
    output logic                               repair,
    output logic                               clearing,
           ulm_coef_if.store                   coef_mu,
           ulm_coef_if.store                   coef_ag,
           ulm_bist_if.ram                     bist
);
endmodule
