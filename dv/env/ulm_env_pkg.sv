package ulm_env_pkg;

  timeunit 1ns; timeprecision 1ps;

  // GEOMETRY
`ifdef ULM_NUM_SLOTS
  localparam int TB_NUM_SLOTS = `ULM_NUM_SLOTS;
`else
  localparam int TB_NUM_SLOTS = 4096;
`endif
  localparam int TB_PORTS = 8;
  localparam int TB_CHANNELS = 16;
  localparam int TB_BINS = 8;
  localparam int TB_GROUPS = 32;
  localparam int TB_GROUPS_PER_PORT = 4;
  localparam int TB_HIT_W = TB_CHANNELS * TB_BINS;
  localparam int TB_TAG_W = 12;
  localparam int TB_MAX_K = 128;
  localparam int TB_TEMPLATES = 4;
  localparam int TB_MIN_ORBIT = 80;
  localparam int TB_CYCLES_PER_XING = 12;

  // FIXED-POINT CONSTANTS
  localparam int LN2_Q16 = 45426;
  localparam int ZC_POISON = 8191;
  localparam int HS_MAX = (1 << 17) - 1;
  localparam int MU_SAT = 16'hFFFF;
  localparam bit [31:0] INT_POISON = 32'hFFFF_FFFF;

  // RECORD LAYOUT
  localparam int REC_FORMAT_TAG = 8'hA7;
  localparam int REC_VERSION = 2;
  localparam int REC_HEADER_WORDS = 18;
  localparam int REC_MAP_FIRST = 7;
  localparam int REC_MAP_WORDS = 10;
  localparam int REC_SCAN_WORD = 17;
  localparam int REC_AUX_WORDS = 8;
  localparam int REC_TRAILER_WORDS = 2;

  // AUXILIARY HISTOGRAM
  localparam int TB_COINC = 4;
  localparam int AUX_BIN_MAX = (1 << 20) - 1;
  localparam int AUX_COINC_MAX = (1 << 13) - 1;

  // BACKGROUND COUNTERS
  localparam int REC_BKG_WORDS = TB_GROUPS;
  localparam bit [31:0] BKG_POISON = 32'hFFFF_FFFF;

  // COMMAND CODES
  localparam bit [7:0] OPC_BCR = 8'hC7;
  localparam bit [7:0] OPC_ECR = 8'hAD;
  localparam bit [7:0] OPC_SOFT_RESET = 8'hF8;
  localparam bit [7:0] OPC_NIBBLE_START = 8'hEE;
  localparam bit [7:0] OPC_WRITE = 8'hDB;
  localparam bit [7:0] OPC_READ = 8'h94;
  localparam bit [7:0] OPC_STEP = 8'hB3;
  localparam int STEP_W = 16;
  localparam int NSIZE_MIN = 8;
  localparam int NSIZE_SCAN_MIN = 4;
  localparam int NSIZE_MAX = 12;
  localparam int IDLE_GUARD = 8;
  localparam int RDBK_DELAY = 3;
  localparam int RDBK_BITS = 35;
  localparam int RDBK_BUSY = 38;

  // READOUT ECC STATUS
  localparam bit [1:0] ECC_OK = 2'd0;
  localparam bit [1:0] ECC_CORR = 2'd1;
  localparam bit [1:0] ECC_UNCORR = 2'd2;
  localparam bit [1:0] ECC_POISON = 2'd3;

  `include "ulm_env_regs.svh"

  typedef bit [31:0] word_q_t[$];

  // What became of a nibble that was started in a run
  typedef enum int {
    FATE_RECORD,
    FATE_DROP,  // counted in the skip count: no free slot, processing fault or sender fault
    FATE_ABANDON,  // run stop, nibble start or soft reset
    FATE_CLEARED  // dropped, but a soft reset cleared the skip count since
  } nibble_fate_e;

  `include "ulm_crc32.svh"
  `include "ulm_cfg.svh"
  `include "ulm_nibble.svh"
  `include "ulm_expected_record.svh"
  `include "ulm_model.svh"
  `include "ulm_digitizer.svh"
  `include "ulm_frame.svh"
  `include "ulm_cmd_decoder.svh"
  `include "ulm_cmd_source.svh"
  `include "ulm_rdbk_monitor.svh"
  `include "ulm_axi_sink.svh"
  `include "ulm_rdo_monitor.svh"
  `include "ulm_scoreboard.svh"
  `include "ulm_upset_check.svh"
  `include "ulm_coverage.svh"
  `include "ulm_env.svh"
  `include "ulm_model_selftest.svh"

endpackage
