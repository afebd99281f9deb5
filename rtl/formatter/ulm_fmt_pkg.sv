// Types shared by the formatter and its sub-modules.
package ulm_fmt_pkg;
  import ulm_pkg::*;

  localparam int SLOT_W = $clog2(NUM_REC_SLOTS);
  localparam int GROUP_W = $clog2(NUM_GROUPS);

  // Legal codes have even parity, so one flipped bit always gives an illegal code.
  typedef enum logic [2:0] {
    SEND_IDLE = 3'b000,
    SEND_MAP  = 3'b011,
    SEND_RUN  = 3'b101,
    SEND_CUT  = 3'b110
  } send_state_e;

  // Slot pointers and tags are triplicated, so one upset can neither swap records nor mix slots.
  typedef struct packed {
    logic [NUM_REC_SLOTS-1:0][NTAG_W-1:0] tag;
    logic [NUM_REC_SLOTS-1:0]             held;        // slot holds a nibble, whatever its code
    logic [SLOT_W-1:0]                    first_slot;  // claimed earlier while both are in use
    logic [SLOT_W-1:0]                    fill_slot;   // slot of the last successful claim
    logic                                 job_active;
    logic [SLOT_W-1:0]                    job_slot;
    logic [SLOT_W-1:0]                    send_slot;
  } control_t;

  // The flags, edge detectors and the event register are triplicated, because one flipped bit would
  // raise a false event or count a fault twice. The event's zero bits are left out of the copies, so
  // that synthesis still sees them as constants in the error manager.
  typedef struct packed {
    logic               integral_event;
    logic [5:0]         integral_event_idx;
    logic               untrusted_event;
    logic [BUNCH_W-6:0] untrusted_event_idx;
    logic               bkg_event;
    logic [GROUP_W-1:0] bkg_event_idx;
    logic               header_flag_q;
    logic               sender_fault_q;
    logic               header_pending;
    logic               word_pending;
    logic               sender_pending;
    logic               sender_pending_parity;
    logic               valid;
    ulm_ev_e            code;
    logic [NTAG_W-1:0]  tag;
    logic [7:0]         source;  // unit and field
    logic [BUNCH_W-1:0] index;
  } event_state_t;

endpackage
