  // CLOCKED FLIPS
  // A test asks for a flip at the negedge where it strikes, and a process woken by the request makes
  // the write in the same time step. No suspendable process then writes a design register, because
  // the logic behind such a register would be evaluated again at every clock edge in a Verilator build.
  typedef enum int {
    FLIP_UNIT_FAULTS,
    FLIP_UNIT_ACC,
    FLIP_UNIT_MU,
    FLIP_UNIT_AG,
    FLIP_UNIT_FMT,
    FLIP_UNIT_EM,
    FLIP_UNIT_CMD,
    FLIP_UNIT_BKG,
    FLIP_UNIT_TPL
  } flip_unit_e;

  // Held inputs of a stalled unit, forced and later released. A test that keeps the afterglow unit busy
  // past the bounds on purpose holds its progress count at zero and the formatter's bound paused.
  typedef enum int {
    HOLD_READOUT,
    HOLD_COEF_AG_ACK,
    HOLD_JOB_DONE,
    HOLD_AG_PROGRESS,
    HOLD_FMT_PROGRESS
  } hold_site_e;

  // The requests are named events rather than strobe bits, because a bit given a random start value
  // wakes its process once at time zero. The test reads the result back this long after the request,
  // well inside half a clock period.
  localparam realtime FLIP_SETTLE = 0.1;

  flip_unit_e flip_unit;
  int flip_site;  // target enum of the unit's tests
  int unsigned flip_site_index;
  int unsigned flip_site_bit;
  event flip_request;
  logic [1023:0] flip_old;
  logic [1023:0] flip_new;

  hold_site_e hold_site;
  event hold_request;
  event release_request;

  // One bit of a site flipped in place, with the value before and after
`define TB_SITE_FLIP_BIT(target, bit_index) \
  begin \
    flip_old = 1024'(target); \
    `ULM_FLIP(target, bit_index); \
    flip_new = 1024'(target); \
  end

`define TB_SITE_FLIP(target) `TB_SITE_FLIP_BIT(target, flip_site_bit)

`define TB_SITE_FLIP_SCALAR(target) \
  begin \
    flip_old = 1024'(target); \
    target = ~target; \
    flip_new = 1024'(target); \
  end

  // The old and new values are zero when no site of the unit answered
  task automatic request_flip(flip_unit_e unit, int site, int unsigned index, int unsigned bit_index,
                              output logic [1023:0] old_value, output logic [1023:0] new_value);
    /*verilator no_inline_task*/
    flip_unit = unit;
    flip_site = site;
    flip_site_index = index;
    flip_site_bit = bit_index;
    flip_old = '0;
    flip_new = '0;
    ->flip_request;
    #(FLIP_SETTLE);
    old_value = flip_old;
    new_value = flip_new;
  endtask

  task automatic hold_low(hold_site_e site);
    /*verilator no_inline_task*/
    hold_site = site;
    ->hold_request;
    #(FLIP_SETTLE);
  endtask

  task automatic release_hold(hold_site_e site);
    /*verilator no_inline_task*/
    hold_site = site;
    ->release_request;
    #(FLIP_SETTLE);
  endtask

  always @(hold_request) begin
    case (hold_site)
      HOLD_READOUT: begin
        force `ULM_RDO_VALID = 1'b0;
        force `ULM_RDO_DONE = 1'b0;
      end
      HOLD_COEF_AG_ACK: force `ULM_COEF_AG_ACK = 1'b0;
      HOLD_AG_PROGRESS: force `ULM_AG_ELAPSED = '0;
      HOLD_FMT_PROGRESS: force `ULM_FMT_BOUND_PAUSE = 1'b1;
      default: force `ULM_JOB_DONE = 1'b0;
    endcase
  end

  always @(release_request) begin
    case (hold_site)
      HOLD_READOUT: begin
        release `ULM_RDO_VALID;
        release `ULM_RDO_DONE;
      end
      HOLD_COEF_AG_ACK: release `ULM_COEF_AG_ACK;
      HOLD_AG_PROGRESS: release `ULM_AG_ELAPSED;
      HOLD_FMT_PROGRESS: release `ULM_FMT_BOUND_PAUSE;
      default: release `ULM_JOB_DONE;
    endcase
  end
