// Detection events towards the error manager, at most one per cycle.
interface ulm_err_if;
  import ulm_pkg::*;

  logic valid;
  ulm_event_t ev;

  modport src(output valid, output ev);
  modport dst(input valid, input ev);
endinterface
