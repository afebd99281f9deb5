// Correction job from the formatter to the afterglow unit.
interface ulm_job_if;
  import ulm_pkg::*;

  logic start;                                  // pulse
  logic [$clog2(NUM_REC_SLOTS)-1:0] slot;
  logic [NTAG_W-1:0] tag;
  logic busy;
  logic done;                                   // pulse
  logic [MUC_W-1:0] pedestal;                   // signed Q4.11, valid with done

  modport fmt(output start, output slot, output tag, input busy, input done, input pedestal);
  modport ag(input start, input slot, input tag, output busy, output done, output pedestal);
endinterface
