// Types shared by the sub-modules of the mu unit.
package ulm_mu_pkg;
  import ulm_pkg::*;

  localparam int LANES = 3;  // log pipelines
  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int MU_SUM_W = MU_W + GROUP_W + 1;  // 32 gained values
  localparam int COUNT_W = GROUP_W + 1;  // 0..32 groups

  // one readout word waiting for the log pipelines
  typedef struct packed {
    ulm_hdata_t word;
    logic [BUNCH_W-1:0] bunch;
    logic [PORT_W-1:0] port;
    logic excluded;
    logic last;  // last word of its bunch
  } ulm_mu_word_t;

  // one group of one word
  typedef struct packed {
    logic [ZC_W-1:0] zc;
    logic [HS_W-1:0] hs;
    logic [GROUP_W-1:0] group;
    logic [BUNCH_W-1:0] bunch;
    logic excluded;
    logic last;  // last value of its bunch
  } ulm_mu_value_t;

  // sideband carried through the log and gain pipelines
  typedef struct packed {
    logic [HS_W-1:0] hs;
    logic [GROUP_W-1:0] group;
    logic [BUNCH_W-1:0] bunch;
    logic excluded;
    logic last;
    logic zero;  // N0 = 0
    logic gain_bad;  // the group's gain failed parity when this value read it
  } ulm_mu_side_t;

  // gained mu of one group
  typedef struct packed {
    logic valid;
    logic [MU_W-1:0] mu;
    ulm_mu_side_t side;
  } ulm_mu_result_t;

  // EV_PARITY fields of the mu unit
  typedef enum logic [3:0] {
    PARITY_GAIN = 4'd0,
    PARITY_MU_INTEGRAL = 4'd1,
    PARITY_HIT_INTEGRAL = 4'd2,
    PARITY_STRAY = 4'd3,
    PARITY_LANE = 4'd4  // lane copies disagree or an adder input fails parity
  } ulm_mu_parity_field_e;

  // one bunch average on its way to the slot
  typedef struct packed {
    logic [BUNCH_W-1:0] bunch;
    logic untrusted;
  } ulm_mu_bunch_t;

endpackage
