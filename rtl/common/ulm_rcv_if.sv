// Fault report and recovery between one processing unit and the error manager.
interface ulm_rcv_if;
  import ulm_pkg::*;

  logic fault;                // unreachable state or progress bound passed, held until reinit
  logic timeout;              // with fault: the progress bound was passed
  logic [NTAG_W-1:0] tag;     // with fault: nibble in processing
  logic reinit;               // pulse: return to idle and drop the nibble in processing

  modport unit(output fault, output timeout, output tag, input reinit);
  modport em(input fault, input timeout, input tag, output reinit);
endinterface
