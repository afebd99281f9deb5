// Slot claim, integrals and hand-over from the mu unit to the formatter.
interface ulm_fill_if;
  import ulm_pkg::*;

  logic                             avail;  // a slot is FREE
  logic [$clog2(NUM_REC_SLOTS)-1:0] free_slot;  // the slot a claim takes
  logic                             claim;  // pulse at readout start, takes free_slot if avail
  logic [               NTAG_W-1:0] claim_tag;
  logic                             int_wr;
  logic [                      5:0] int_idx;  // 2g: mu integral, 2g+1: hit integral
  logic [                INT_W-1:0] int_data;
  logic                             done;  // pulse, slot goes to CORRECT
  logic [$clog2(NUM_REC_SLOTS)-1:0] done_slot;
  logic [           NUM_GROUPS-1:0] done_mask;  // valid-group mask of the nibble

  modport mu(
      input avail,
      input free_slot,
      output claim,
      output claim_tag,
      output int_wr,
      output int_idx,
      output int_data,
      output done,
      output done_slot,
      output done_mask
  );
  modport fmt(
      output avail,
      output free_slot,
      input claim,
      input claim_tag,
      input int_wr,
      input int_idx,
      input int_data,
      input done,
      input done_slot,
      input done_mask
  );
endinterface
