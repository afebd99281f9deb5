// Self-test broadcast to the RAM wrappers of one unit.
interface ulm_bist_if #(
    parameter int NUM_RAMS = 1
);
  import ulm_pkg::*;

  ulm_bist_t cmd;
  logic [NUM_RAMS-1:0] fail;   // sticky until cmd.clear

  modport ctl(output cmd, input fail);
  modport ram(input cmd, output fail);
endinterface
