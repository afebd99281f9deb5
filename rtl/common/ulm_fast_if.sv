// Voted fast commands from the command receiver, one-cycle pulses.
interface ulm_fast_if;
  logic bcr;
  logic ecr;
  logic soft_reset;
  logic nibble_start;

  modport rx(output bcr, output ecr, output soft_reset, output nibble_start);
  modport seq(input bcr, input ecr, input soft_reset, input nibble_start);
endinterface
