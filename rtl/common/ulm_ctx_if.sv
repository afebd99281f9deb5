// Crossing schedule and context issued by the orbit sequencer.
interface ulm_ctx_if;
  import ulm_pkg::*;

  logic [PHASE_W-1:0] phase;  // voted phase, 0 in the strobe cycle
  logic xing;                 // first cycle of phase 0
  ulm_ctx_t ctx;              // context of the crossing that starts with xing
  logic soft_reset;           // pulse with xing at the orbit start where a soft reset acts

  modport seq(output phase, output xing, output ctx, output soft_reset);
  modport unit(input phase, input xing, input ctx, input soft_reset);
endinterface
