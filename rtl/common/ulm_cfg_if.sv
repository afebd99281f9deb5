// Voted configuration and control from the register file.
interface ulm_cfg_if;
  import ulm_pkg::*;

  ulm_cfg_t cfg;
  ulm_ctrl_t ctrl;

  modport rf(output cfg, output ctrl);
  modport unit(input cfg, input ctrl);
endinterface
