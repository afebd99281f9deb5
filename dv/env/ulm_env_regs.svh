  // REGISTER MAP
  localparam bit [9:0] REG_ID = 10'h000;
  localparam bit [9:0] REG_CONTROL = 10'h001;
  localparam bit [9:0] REG_CLEAR = 10'h002;
  localparam bit [9:0] REG_SELFTEST = 10'h003;
  localparam bit [9:0] REG_STATUS = 10'h004;
  localparam bit [9:0] REG_SELFTEST_RESULT = 10'h005;
  localparam bit [9:0] REG_SCAN_STATUS = 10'h006;
  localparam bit [9:0] REG_ORBIT_LEN = 10'h010;
  localparam bit [9:0] REG_BC_OFFSET = 10'h011;
  localparam bit [9:0] REG_NIBBLE_SIZE = 10'h012;
  localparam bit [9:0] REG_AFTERGLOW_K = 10'h013;
  localparam bit [9:0] REG_STRAY = 10'h014;
  localparam bit [9:0] REG_GROUP_ENABLE = 10'h015;
  localparam bit [9:0] REG_RECORD_SECTIONS = 10'h016;
  localparam bit [9:0] REG_LE_SCAN_PORTS = 10'h017;
  localparam bit [9:0] REG_PORT_DELAY = 10'h018;
  localparam bit [9:0] REG_LE_WINDOW = 10'h01A;
  localparam bit [9:0] REG_COINC_PAIR = 10'h01C;
  localparam bit [9:0] REG_OOT_WINDOW = 10'h01E;
  localparam bit [9:0] REG_CHAN_MASK = 10'h020;
  localparam bit [9:0] REG_SCAN_CONTROL = 10'h024;
  localparam bit [9:0] REG_TEMPLATE_SELECT0 = 10'h025;  // groups 0 to 15
  localparam bit [9:0] REG_TEMPLATE_SELECT1 = 10'h026;  // groups 16 to 31
  localparam bit [9:0] REG_GROUP_MASK = 10'h030;
  localparam bit [9:0] REG_RF_COUNTER = 10'h040;
  localparam bit [9:0] REG_EM_COUNTER = 10'h080;
  localparam bit [9:0] REG_COEF_H = 10'h100;
  localparam bit [9:0] REG_COEF_GAIN = 10'h140;
  localparam bit [9:0] REG_COEF_FILL = 10'h200;
  localparam bit [9:0] REG_COEF_HT1 = 10'h280;  // templates 1 to 3, 64 words each
  localparam bit [9:0] REG_COEF_HT2 = 10'h2C0;
  localparam bit [9:0] REG_COEF_HT3 = 10'h300;
  localparam bit [31:0] ID_VALUE = 32'h554C_4D01;

  // First coefficient word of a template
  function automatic bit [9:0] template_base(int unsigned template_index);
    return template_index == 0 ? REG_COEF_H : REG_COEF_HT1 + 10'(64 * (template_index - 1));
  endfunction

  // RF COUNTERS
  localparam int RFC_CMD_OPCODE = 0;
  localparam int RFC_CMD_PARITY = 1;
  localparam int RFC_CMD_RELEASE = 2;
  localparam int RFC_CMD_GUARD = 3;
  localparam int RFC_READ_BUSY = 4;
  localparam int RFC_WRITE_REFUSED = 5;
  localparam int RFC_RUN_REFUSED = 6;
  localparam int RFC_SELFTEST_REFUSED = 7;
  localparam int RFC_CFG_VOTE = 8;
  localparam int RFC_COEF_VOTE = 9;
  localparam int RFC_BAD_ADDR = 10;
  localparam int RFC_STEP_IGNORED = 11;

  // EVENT CODES
  localparam int EV_NIB_OPEN = 1;
  localparam int EV_PORT_PARITY = 2;
  localparam int EV_PORT_TAG = 3;
  localparam int EV_BCR_EARLY = 4;
  localparam int EV_BCR_LATE = 5;
  localparam int EV_BCR_MISSING = 6;
  localparam int EV_BCR_JUMP = 7;
  localparam int EV_STROBE = 8;
  localparam int EV_HIST_SBE = 9;
  localparam int EV_HIST_DBE = 10;
  localparam int EV_HIST_POISON = 11;
  localparam int EV_EXCLUDED = 12;
  localparam int EV_SATURATED = 13;
  localparam int EV_COEF_LOAD = 16;
  localparam int EV_TIMEOUT = 18;
  localparam int EV_ILLEGAL = 19;
  localparam int EV_PARITY = 20;
  localparam int EV_AUX_SBE = 21;
  localparam int EV_AUX_DBE = 22;
  localparam int EV_SCAN_OPEN = 23;
  localparam int EV_STEP_UNCERTAIN = 24;
  localparam int EM_CODES_USED = 25;  // EM counter indices from here to 63 read 0

  // SCAN WORD
  localparam int SCAN_FLAG_BIT = 31;
  localparam int SCAN_UNCERTAIN_BIT = 30;

  // STATUS BITS
  localparam int ST_IDLE = 0;
  localparam int ST_RUN = 1;
  localparam int ST_LOCKED = 2;
  localparam int ST_SELFTEST_BUSY = 3;
  localparam int ST_SELFTEST_DONE = 4;

  // RECORD_SECTIONS BITS
  localparam int SECTION_AUX = 0;
  localparam int SECTION_BKG = 1;

  // SELFTEST_RESULT BITS
  localparam int STR_AUX_HIST = 17;
  localparam int STR_SLOT_AUX = 18;  // slot 0, then slot 1 in bit 19
