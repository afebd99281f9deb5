// Shared widths, register map, record layout and types of the luminosity block.
`ifndef ULM_NUM_SLOTS
`define ULM_NUM_SLOTS 4096
`endif

package ulm_pkg;

  // SIZES
  localparam int NUM_SLOTS         = `ULM_NUM_SLOTS;  // bunch slots held in memory
  localparam int MAX_SLOTS         = 4096;            // largest orbit the fields describe
  localparam int NUM_PORTS         = 8;
  localparam int PORT_CHANNELS     = 16;
  localparam int NUM_BINS          = 8;
  localparam int PORT_HIT_W        = PORT_CHANNELS * NUM_BINS;  // 128
  localparam int PORT_TAG_W        = 12;
  localparam int GROUPS_PER_PORT   = 4;
  localparam int NUM_GROUPS        = NUM_PORTS * GROUPS_PER_PORT;  // 32
  localparam int NUM_BANKS         = 4;
  localparam int PORTS_PER_BANK    = 2;
  localparam int NUM_PHASES        = 12;
  localparam int PHASE_W           = 4;
  localparam int FREE_PHASE        = 11;  // no unit acts in this phase: it may be held or skipped

  localparam int BUNCH_W           = 12;
  localparam int LEN_W             = 13;  // orbit length 80..4096
  localparam int ORBIT_W           = 32;
  localparam int NIBBLE_W          = 32;
  localparam int NTAG_W            = 2;   // nibble tag
  localparam int NUM_MAPS          = 1 << NTAG_W;
  localparam int NSIZE_W           = 4;   // nibble size exponent 8..12, 4..12 in scan mode
  localparam int NSIZE_MIN         = 8;
  localparam int NSIZE_SCAN_MIN    = 4;
  localparam int NSIZE_MAX         = 12;
  localparam int SCAN_STEP_W       = 16;  // scan step number
  localparam int MIN_ORBIT         = 80;  // shortest orbit accepted at run enable
  localparam int DELAY_W           = 6;   // port alignment delay 0..63
  localparam int DELAY_DEPTH       = 64;

  // GROUP COUNTS AND HISTOGRAM WORDS
  localparam int HITCNT_W          = 5;   // 0..16 channels
  localparam int ZC_W              = 13;  // zero crossings 0..4096, 8191 = poison
  localparam int HS_W              = 17;  // hit sum 0..65536
  localparam logic [ZC_W-1:0] ZC_POISON = '1;
  localparam int HGROUP_W          = ZC_W + HS_W;  // 30
  localparam int HDATA_W           = GROUPS_PER_PORT * HGROUP_W;  // 120
  localparam int HCHECK_W          = 8;
  localparam int HWORD_W           = HDATA_W + HCHECK_W;  // 128

  // AUXILIARY HISTOGRAM
  localparam int NUM_COINC         = 4;   // group pairs
  localparam int LECNT_W           = 8;   // 0..128 channels per crossing
  localparam int AUX_BIN_W         = 20;  // leading-edge bin and out-of-time sums
  localparam int AUX_COINC_W       = 13;  // coincidence counts
  localparam int AUX_CHECK_W       = 8;   // check bits of each codeword
  localparam int AUX_CW01_DATA_W   = 4 * AUX_BIN_W;  // 80, bins 0..3 and bins 4..7
  localparam int AUX_CW2_DATA_W    = NUM_COINC * AUX_COINC_W + AUX_BIN_W;  // 72
  localparam int AUX_WORD_W        = 256;
  localparam int AUX_CHECK_NUM     = NUM_BINS + 2;  // parity bits: one per le_count, coinc, oot_count
  localparam int REC_AUX_WORDS     = 8;   // record words per bunch in the auxiliary section

  // BACKGROUND COUNTERS
  localparam int BKG_W             = 32;  // out-of-time sum per group and nibble
  localparam logic [BKG_W-1:0] BKG_POISON = '1;  // a sum that failed parity, never reached
  localparam int REC_BKG_WORDS     = NUM_GROUPS;  // record words of the background section

  // NUMERICS
  localparam int MU_W              = 16;  // raw mu, unsigned Q4.12
  localparam int MU_FRAC           = 12;
  localparam logic [MU_W-1:0] MU_SAT = '1;
  localparam int MUC_W             = 16;  // corrected mu, signed Q4.11
  localparam int MUC_FRAC          = 11;
  localparam int Y_W               = 20;  // afterglow recursion value, signed Q7.12
  localparam int H_W               = 16;  // afterglow coefficient, unsigned Q0.16
  localparam int K_MAX             = 128;
  localparam int K_W               = 8;
  localparam int NUM_TEMPLATES     = 4;   // afterglow templates, one selected per group
  localparam int TPL_W             = 2;
  localparam int CLS_N_W           = 6;   // valid groups of one template class at a bunch, 0..32
  localparam int GAIN_W            = 16;  // group gain, unsigned Q2.14
  localparam int GAIN_FRAC         = 14;
  localparam int INT_W             = 32;  // group integrals
  localparam int LN2_Q16           = 45426;  // round(2^16 ln 2)
  localparam int LOG_TABLE_SIZE    = 256;

  // SLOT WORDS
  localparam int SLOT_DATA_W       = 32;  // {corrected, raw}
  localparam int SLOT_CHECK_W      = 7;
  localparam int SLOT_WORD_W       = SLOT_DATA_W + SLOT_CHECK_W;  // 39
  localparam int NUM_REC_SLOTS     = 2;
  localparam int SLOT_RD_LAT       = 3;   // slot read request to rvalid, cycles

  // COMMAND LINE
  localparam int CHIP_ID_W         = 5;
  localparam int REG_ADDR_W        = 10;
  localparam int REG_DATA_W        = 32;
  localparam int OPCODE_W          = 8;
  localparam int GROUP_PAYLOAD_W   = 7;   // every eighth bit of a frame is a one
  localparam int IDLE_GUARD        = 8;   // idle crossings needed after a flushed frame
  localparam int SURVEILLANCE      = 171;
  localparam int RDBK_GAP          = 3;   // crossings from read frame end to preamble
  localparam int RDBK_BITS         = 35;  // '101' and 32 data bits
  localparam int RDBK_BUSY         = 38;
  localparam logic [OPCODE_W-1:0] OPC_BCR     = 8'hC7;
  localparam logic [OPCODE_W-1:0] OPC_ECR     = 8'hAD;
  localparam logic [OPCODE_W-1:0] OPC_SRESET  = 8'hF8;
  localparam logic [OPCODE_W-1:0] OPC_NSTART  = 8'hEE;
  localparam logic [OPCODE_W-1:0] OPC_WRITE   = 8'hDB;
  localparam logic [OPCODE_W-1:0] OPC_READ    = 8'h94;
  localparam logic [OPCODE_W-1:0] OPC_STEP    = 8'hB3;

  // REGISTER MAP
  localparam logic [REG_ADDR_W-1:0] REG_ID          = 10'h000;  // RO
  localparam logic [REG_ADDR_W-1:0] REG_CONTROL     = 10'h001;  // RW any time: run enable
  localparam logic [REG_ADDR_W-1:0] REG_CLEAR       = 10'h002;  // W any time: counter clear
  localparam logic [REG_ADDR_W-1:0] REG_SELFTEST    = 10'h003;  // W idle only: start
  localparam logic [REG_ADDR_W-1:0] REG_STATUS      = 10'h004;  // RO
  localparam logic [REG_ADDR_W-1:0] REG_SELFTEST_RESULT = 10'h005;  // RO, fail bit per RAM
  localparam logic [REG_ADDR_W-1:0] REG_SCAN_STATUS = 10'h006;  // RO, scan word of the running nibble
  localparam logic [REG_ADDR_W-1:0] REG_ORBIT_LEN   = 10'h010;  // config, idle only
  localparam logic [REG_ADDR_W-1:0] REG_BC_OFFSET   = 10'h011;
  localparam logic [REG_ADDR_W-1:0] REG_NIBBLE_SIZE = 10'h012;
  localparam logic [REG_ADDR_W-1:0] REG_AFTERGLOW_K = 10'h013;
  localparam logic [REG_ADDR_W-1:0] REG_STRAY       = 10'h014;
  localparam logic [REG_ADDR_W-1:0] REG_GROUP_ENABLE = 10'h015;
  localparam logic [REG_ADDR_W-1:0] REG_RECORD_SECTIONS = 10'h016;  // bit 0: auxiliary, bit 1: background section
  localparam logic [REG_ADDR_W-1:0] REG_LE_SCAN_PORTS = 10'h017;    // bit p: port p in the bins
  localparam logic [REG_ADDR_W-1:0] REG_PORT_DELAY0 = 10'h018;  // ports 0..3, 8 bits each
  localparam logic [REG_ADDR_W-1:0] REG_PORT_DELAY1 = 10'h019;  // ports 4..7
  localparam logic [REG_ADDR_W-1:0] REG_LE_WINDOW0  = 10'h01A;  // ports 0..3, 8 bits each
  localparam logic [REG_ADDR_W-1:0] REG_LE_WINDOW1  = 10'h01B;  // ports 4..7
  localparam logic [REG_ADDR_W-1:0] REG_COINC_PAIR0 = 10'h01C;  // pairs 0, 1: {b[12:8], a[4:0]} per half
  localparam logic [REG_ADDR_W-1:0] REG_COINC_PAIR1 = 10'h01D;  // pairs 2, 3
  localparam logic [REG_ADDR_W-1:0] REG_OOT_WINDOW0 = 10'h01E;  // ports 0..3, as LE_WINDOW
  localparam logic [REG_ADDR_W-1:0] REG_OOT_WINDOW1 = 10'h01F;  // ports 4..7
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_MASK   = 10'h020;  // 4 words, 2 ports each
  localparam logic [REG_ADDR_W-1:0] REG_SCAN_CONTROL = 10'h024;  // bit 0: scan mode
  localparam logic [REG_ADDR_W-1:0] REG_TEMPLATE_SELECT0 = 10'h025;  // groups 0..15, bits 2g+1:2g
  localparam logic [REG_ADDR_W-1:0] REG_TEMPLATE_SELECT1 = 10'h026;  // groups 16..31
  localparam logic [REG_ADDR_W-1:0] REG_GROUP_MASK  = 10'h030;  // 16 words, 2 groups each
  localparam logic [REG_ADDR_W-1:0] REG_RF_COUNT    = 10'h040;  // 16 regfile counters, RO
  localparam logic [REG_ADDR_W-1:0] REG_EM_COUNT    = 10'h080;  // 64 error manager counters, RO
  localparam logic [REG_ADDR_W-1:0] REG_COEF_H      = 10'h100;  // 64 words, h[2i+1] low, h[2i+2] high
  localparam logic [REG_ADDR_W-1:0] REG_COEF_GAIN   = 10'h140;  // 16 words, gain[2i] low, gain[2i+1] high
  localparam logic [REG_ADDR_W-1:0] REG_COEF_FILL   = 10'h200;  // NUM_SLOTS/32 words, bit set = filled bunch
  localparam logic [REG_ADDR_W-1:0] REG_COEF_HT1    = 10'h280;  // template 1, laid out as REG_COEF_H
  localparam logic [REG_ADDR_W-1:0] REG_COEF_HT2    = 10'h2C0;  // template 2
  localparam logic [REG_ADDR_W-1:0] REG_COEF_HT3    = 10'h300;  // template 3
  localparam int H_WORDS    = K_MAX / 2;
  localparam int GAIN_WORDS = NUM_GROUPS / 2;
  localparam int FILL_WORDS = (NUM_SLOTS + 31) / 32;
  // store layout: template 0, gains, filling mask, templates 1 to 3
  localparam int COEF_WORDS = NUM_TEMPLATES * H_WORDS + GAIN_WORDS + FILL_WORDS;  // store depth
  localparam int COEF_ADDR_W = $clog2(COEF_WORDS);
  localparam int COEF_GAIN_BASE = H_WORDS;
  localparam int COEF_FILL_BASE = H_WORDS + GAIN_WORDS;
  localparam int COEF_TPL_BASE  = H_WORDS + GAIN_WORDS + FILL_WORDS;  // template 1, then 2 and 3
  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h554C_4D01;

  // regfile counters (REG_RF_COUNT + index)
  localparam int RFC_CMD_OPCODE    = 0;   // unknown opcode flushed
  localparam int RFC_CMD_PARITY    = 1;   // bad parity or marker flushed
  localparam int RFC_CMD_RELEASE   = 2;   // surveillance release
  localparam int RFC_CMD_GUARD     = 3;   // frames lost while waiting for idle guard
  localparam int RFC_READ_BUSY     = 4;   // read refused, read-back line busy
  localparam int RFC_WRITE_REFUSED = 5;   // write refused outside idle
  localparam int RFC_RUN_REFUSED   = 6;   // run enable refused
  localparam int RFC_SELFTEST_REFUSED = 7;
  localparam int RFC_CFG_VOTE      = 8;   // configuration copy outvoted
  localparam int RFC_COEF_VOTE     = 9;   // coefficient copy outvoted
  localparam int RFC_BAD_ADDR      = 10;  // write or read to an unmapped address
  localparam int RFC_STEP_IGNORED  = 11;  // SCAN_STEP with scan mode off or acting outside a run
  localparam int NUM_RF_COUNT      = 16;

  // CONFIGURATION (voted, from the register file)
  typedef struct packed {
    logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0] chan_mask;   // bit set = channel used
    logic [NUM_GROUPS-1:0][PORT_CHANNELS-1:0] group_mask; // bit set = channel in group
    logic [NUM_PORTS-1:0][DELAY_W-1:0] port_delay;
    logic [NUM_PORTS-1:0][2:0] le_first;                  // first bin of the window
    logic [NUM_PORTS-1:0][2:0] le_last;                   // last bin of the window
    logic [NUM_PORTS-1:0][2:0] oot_first;                 // first bin of the out-of-time window
    logic [NUM_PORTS-1:0][2:0] oot_last;                  // last bin of the out-of-time window
    logic [NUM_PORTS-1:0] le_scan_ports;                  // ports of the leading-edge bins
    logic [NUM_COINC-1:0][4:0] coinc_a;                   // first group of each pair
    logic [NUM_COINC-1:0][4:0] coinc_b;                   // second group of each pair
    logic sec_aux;                                        // RECORD_SECTIONS bit 0
    logic sec_bkg;                                        // RECORD_SECTIONS bit 1
    logic scan_mode;                                      // SCAN_CONTROL bit 0
    logic [NUM_GROUPS-1:0][TPL_W-1:0] template_sel;       // TEMPLATE_SELECT0, 1
    logic [NUM_GROUPS-1:0] group_enable;
    logic [LEN_W-1:0] orbit_len;
    logic [BUNCH_W-1:0] bc_offset;
    logic [NSIZE_W-1:0] nibble_size;
    logic [K_W-1:0] afterglow_k;
    logic [7:0] stray_frac;                               // band as a fraction of the median, Q0.8
    logic [3:0] stray_strikes;                            // M
    logic [5:0] stray_min_clean;                          // fewest clean groups for an update
  } ulm_cfg_t;

  // control pulses and levels from the register file
  typedef struct packed {
    logic run_enable;       // level, accepted value
    logic clear_counters;   // pulse
    logic selftest_start;   // pulse
  } ulm_ctrl_t;

  // CROSSING CONTEXT
  typedef struct packed {
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    logic [NTAG_W-1:0] tag;
    logic restart;    // first orbit of a nibble
    logic discard;    // restart whose old content is neither sent nor checked
    logic run;        // crossing belongs to a nibble being counted
    logic nib_bad;    // sticky: all groups of this nibble invalid so far
  } ulm_ctx_t;

  // HISTOGRAM WORD
  typedef struct packed {
    logic [ZC_W-1:0] zc;
    logic [HS_W-1:0] hs;
  } ulm_hgroup_t;

  typedef ulm_hgroup_t [GROUPS_PER_PORT-1:0] ulm_hdata_t;

  typedef enum logic [1:0] {
    ECC_OK     = 2'd0,
    ECC_CORR   = 2'd1,
    ECC_UNCORR = 2'd2,
    ECC_POISON = 2'd3
  } ulm_ecc_e;

  // ERROR EVENTS
  typedef enum logic [4:0] {
    EV_NONE         = 5'd0,
    EV_NIB_OPEN     = 5'd1,   // a: nibble number, b: first orbit
    EV_PORT_PARITY  = 5'd2,   // a: port mask, b: bunch
    EV_PORT_TAG     = 5'd3,   // a: port mask, b: bunch
    EV_BCR_EARLY    = 5'd4,   // b: {orbit offset, bunch}
    EV_BCR_LATE     = 5'd5,
    EV_BCR_MISSING  = 5'd6,
    EV_BCR_JUMP     = 5'd7,   // b: position
    EV_STROBE       = 5'd8,   // b: position
    EV_HIST_SBE     = 5'd9,   // a: {port, bunch}
    EV_HIST_DBE     = 5'd10,  // a: {port, bunch}, uncorrectable or poisoned at readout
    EV_HIST_POISON  = 5'd11,  // a: {port, bunch}, poison written in a normal crossing
    EV_EXCLUDED     = 5'd12,  // a: {port, bunch}, word left out by the mu unit
    EV_SATURATED    = 5'd13,  // a: {group, bunch}, N0 = 0 left out of the average
    EV_SLOT_SBE     = 5'd14,  // a: bunch
    EV_SLOT_DBE     = 5'd15,  // a: bunch
    EV_COEF_LOAD    = 5'd16,  // a: coefficient word, copies disagreed on a load
    EV_DELAY_SBE    = 5'd17,  // reserved
    EV_TIMEOUT      = 5'd18,  // a: unit, progress bound passed
    EV_ILLEGAL      = 5'd19,  // a: unit, unreachable state or impossible combination
    EV_PARITY       = 5'd20,  // a: {unit[31:28], field[27:24], index[23:0]}, working-state parity
    EV_AUX_SBE      = 5'd21,  // a: bunch, corrected auxiliary word
    EV_AUX_DBE      = 5'd22,  // a: bunch, auxiliary word read out uncorrectable or poisoned
    EV_SCAN_OPEN    = 5'd23,  // a: scan word of the nibble opened in scan mode
    EV_STEP_UNCERTAIN = 5'd24 // frame flushed in scan mode during the nibble
  } ulm_ev_e;

  localparam int NUM_EV_CODES = int'(EV_STEP_UNCERTAIN) + 1;

  // processing units, in EV_TIMEOUT, EV_ILLEGAL and EV_PARITY events
  typedef enum logic [3:0] {
    UNIT_ACC = 4'd0,
    UNIT_MU  = 4'd1,
    UNIT_AG  = 4'd2,
    UNIT_FMT = 4'd3,
    UNIT_SEQ = 4'd4,
    UNIT_CMD = 4'd5,
    UNIT_EM  = 4'd6,
    UNIT_AUX = 4'd7,
    UNIT_BKG = 4'd8
  } ulm_unit_e;

  // EV_PARITY field of the afterglow unit for a check that failed inside one series (index: the
  // series); it marks only the bunches whose value took that series and leaves ag_parity clear
  localparam logic [3:0] AG_FIELD_SERIES = 4'd8;

  // an integral whose working copy failed parity is sent as this value, which no sum can reach
  localparam logic [INT_W-1:0] INT_POISON = '1;

  typedef struct packed {
    ulm_ev_e code;
    logic [NTAG_W-1:0] tag;
    logic [31:0] a;
    logic [31:0] b;
  } ulm_event_t;

  // SCAN WORD, record header word 17
  typedef struct packed {
    logic scan;
    logic uncertain;
    logic [13:0] zero;
    logic [SCAN_STEP_W-1:0] step;
  } ulm_scan_word_t;

  // ERROR MAP, record header words 7 to 17
  typedef struct packed {
    logic first_slot_dbe_valid;
    logic [6:0] reserved;
    logic [7:0] coef_events;     // coefficient loads with a disagreeing copy, saturating
    logic [2:0] spare;
    logic ag_parity;             // afterglow working state failed parity: every corrected value untrusted
    logic [BUNCH_W-1:0] first_slot_dbe_bunch;
  } ulm_map_w14_t;

  typedef struct packed {
    logic [7:0] port_flags;     // any port error
    logic [7:0] port_tag_flags; // tag error among them
    logic bcr_early;
    logic bcr_late;
    logic bcr_missing;
    logic bcr_jump;
    logic strobe;
    logic all_invalid;
    logic timeout;              // processing timeout or illegal state
    logic parity;               // working-state parity failure
    logic [7:0] bcr_count;      // BCR anomalies, saturating
  } ulm_map_w7_t;

  typedef struct packed {
    logic [NIBBLE_W-1:0] nibble;
    logic [ORBIT_W-1:0] first_orbit;
    ulm_map_w7_t w7;
    logic [31:0] jump_pos;       // w8: {orbit offset in nibble, bunch} of the first jump or strobe error
    logic [15:0] hist_dbe;       // w9 high, saturating
    logic [15:0] hist_sbe;       // w9 low, saturating
    logic [31:0] hist_first;     // w10: {valid, 0[14:0], port[2:0], 0, bunch[11:0]} first uncorrectable
    logic [15:0] saturated;      // w11 high
    logic [15:0] excluded;       // w11 low
    logic [31:0] excl_first;     // w12: {valid, 0[14:0], port[2:0], 0, bunch[11:0]} first excluded
    logic [15:0] slot_dbe;       // w13 high
    logic [15:0] slot_sbe;       // w13 low
    ulm_map_w14_t w14;
    logic [15:0] aux_dbe;        // w15 high, saturating
    logic [15:0] aux_sbe;        // w15 low, saturating
    logic [31:0] aux_first;      // w16: {valid, 0[18:0], bunch[11:0]} first EV_AUX_DBE
    ulm_scan_word_t scan;        // w17
  } ulm_map_t;

  // RECORD LAYOUT (word index)
  localparam logic [7:0] REC_MAGIC   = 8'hA7;
  localparam logic [3:0] REC_VERSION = 4'h2;
  localparam int REC_FORMAT     = 0;   // {magic, version, 0[2:0], chip_id[4:0], 0[11:2], bkg, aux}
  localparam int REC_NIBBLE     = 1;
  localparam int REC_FIRST_ORB  = 2;
  localparam int REC_GEOMETRY   = 3;   // {K[7:0], 0[3:0], nibble size[3:0], 0[2:0], orbit length[12:0]}
  localparam int REC_VALID_MASK = 4;
  localparam int REC_SKIP       = 5;
  localparam int REC_PEDESTAL   = 6;   // signed Q4.11, sign extended
  localparam int REC_MAP        = 7;   // words 7..16, ulm_map_t without nibble and first orbit
  localparam int REC_MAP_WORDS  = 10;
  localparam int REC_SCAN       = 17;  // ulm_scan_word_t of the map, 0 without scan mode
  localparam int REC_HDR_WORDS  = 18;
  // then L bunch words {corrected, raw}, ceil(L/32) untrusted words,
  // 32 pairs {mu integral, hit integral}, with the auxiliary section 8 words per bunch,
  // with the background section 32 sums, 2 trailer words, the CRC-32

  // AUXILIARY WORD
  // Three SECDED codewords, each {check, data}, the coincidence codeword in the top bits.
  typedef struct packed {
    logic [AUX_BIN_W-1:0] oot;
    logic [NUM_COINC-1:0][AUX_COINC_W-1:0] coinc;
  } ulm_aux_cw2_t;

  typedef struct packed {
    logic [AUX_CHECK_W-1:0] check2;
    ulm_aux_cw2_t data2;                                   // bits 247:176
    logic [AUX_CHECK_W-1:0] check1;
    logic [3:0][AUX_BIN_W-1:0] data1;                      // bins 4..7, bits 167:88
    logic [AUX_CHECK_W-1:0] check0;
    logic [3:0][AUX_BIN_W-1:0] data0;                      // bins 0..3, bits 79:0
  } ulm_aux_word_t;

  // SELF-TEST BROADCAST
  localparam int BIST_ADDR_W = 14;
  typedef struct packed {
    logic active;     // wrappers serve the test port only
    logic ce;
    logic we;
    logic [BIST_ADDR_W-1:0] addr;
    logic data;       // every bit of the word written with this value
    logic check;      // compare the data read in the previous enabled cycle
    logic expect_bit; // every bit of that word must equal this value
    logic clear;      // clear the fail flags
  } ulm_bist_t;

  // TEMPLATE CLASS VALUES, one word of the afterglow class RAM per bunch
  localparam int CLS_DATA_W  = NUM_TEMPLATES * (MU_W + CLS_N_W);  // 88
  localparam int CLS_CHECK_W = 8;
  localparam int CLS_WORD_W  = CLS_DATA_W + CLS_CHECK_W;  // 96
  typedef struct packed {
    logic [NUM_TEMPLATES-1:0][CLS_N_W-1:0] n;  // valid groups that select template t
    logic [NUM_TEMPLATES-1:0][MU_W-1:0] a;     // their mean gain-corrected mu, raw mu when n[t] = 0
  } ulm_cls_t;

  // HELPERS
  // store address of word i (0..H_WORDS-1) of template t
  function automatic logic [COEF_ADDR_W-1:0] coef_h_addr(input logic [TPL_W-1:0] t,
                                                         input logic [$clog2(H_WORDS)-1:0] i);
    if (t == '0) return COEF_ADDR_W'(i);
    return COEF_ADDR_W'(COEF_TPL_BASE + (int'(t) - 1) * H_WORDS + int'(i));
  endfunction

  // round(65536 / count) for an average over count groups, 1 to 32, and 0 for any other count.
  // The mu unit's bunch and class averages and the afterglow combination share this table.
  localparam int RECIP_W = 17;
  function automatic logic [RECIP_W-1:0] group_reciprocal(input logic [CLS_N_W-1:0] count);
    logic [RECIP_W-1:0] value;
    case (count)
      6'd1: value = 17'd65536;
      6'd2: value = 17'd32768;
      6'd3: value = 17'd21845;
      6'd4: value = 17'd16384;
      6'd5: value = 17'd13107;
      6'd6: value = 17'd10923;
      6'd7: value = 17'd9362;
      6'd8: value = 17'd8192;
      6'd9: value = 17'd7282;
      6'd10: value = 17'd6554;
      6'd11: value = 17'd5958;
      6'd12: value = 17'd5461;
      6'd13: value = 17'd5041;
      6'd14: value = 17'd4681;
      6'd15: value = 17'd4369;
      6'd16: value = 17'd4096;
      6'd17: value = 17'd3855;
      6'd18: value = 17'd3641;
      6'd19: value = 17'd3449;
      6'd20: value = 17'd3277;
      6'd21: value = 17'd3121;
      6'd22: value = 17'd2979;
      6'd23: value = 17'd2849;
      6'd24: value = 17'd2731;
      6'd25: value = 17'd2621;
      6'd26: value = 17'd2521;
      6'd27: value = 17'd2427;
      6'd28: value = 17'd2341;
      6'd29: value = 17'd2260;
      6'd30: value = 17'd2185;
      6'd31: value = 17'd2114;
      6'd32: value = 17'd2048;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic logic [NTAG_W-1:0] prev_tag(input logic [NTAG_W-1:0] tag);
    return tag - NTAG_W'(1);
  endfunction

endpackage
