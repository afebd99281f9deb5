// Voted fast commands and scan steps from the command receiver, one-cycle pulses.
interface ulm_fast_if;
  import ulm_pkg::*;

  logic bcr;
  logic ecr;
  logic soft_reset;
  logic nibble_start;
  logic scan_step;             // well-formed SCAN_STEP frame, whatever the scan mode
  logic [SCAN_STEP_W-1:0] step;     // with scan_step
  logic flush;                 // frame flushed or released

  modport rx(output bcr, output ecr, output soft_reset, output nibble_start, output scan_step,
             output step, output flush);
  modport seq(input bcr, input ecr, input soft_reset, input nibble_start, input scan_step,
              input step, input flush);
endinterface
