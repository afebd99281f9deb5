#ifndef ULM_REGS_H
#define ULM_REGS_H

#ifndef ULM_NUM_SLOTS
#define ULM_NUM_SLOTS 4096u
#endif

/* LIMITS */
#define ULM_NUM_PORTS       8u
#define ULM_NUM_GROUPS      32u
#define ULM_MIN_ORBIT       80u
#define ULM_NSIZE_MIN       8u
#define ULM_NSIZE_SCAN_MIN  4u    /* with SCAN_CONTROL bit 0 set */
#define ULM_NSIZE_MAX       12u
#define ULM_STEP_BITS       16u
#define ULM_K_MAX           128u
#define ULM_IDLE_GUARD      8u
#define ULM_SURVEILLANCE    171u
#define ULM_RDBK_GAP        3u
#define ULM_RDBK_BITS       35u
#define ULM_RDBK_BUSY       38u
#define ULM_READ_SPACING    36u   /* crossings between the last bits of two reads */

/* COMMAND OPCODES */
#define ULM_OPC_BCR         0xC7u
#define ULM_OPC_ECR         0xADu
#define ULM_OPC_SRESET      0xF8u
#define ULM_OPC_NSTART      0xEEu
#define ULM_OPC_WRITE       0xDBu
#define ULM_OPC_READ        0x94u
#define ULM_OPC_STEP        0xB3u
#define ULM_FRAME_FAST_BITS  8u
#define ULM_FRAME_READ_BITS  32u
#define ULM_FRAME_STEP_BITS  32u
#define ULM_FRAME_WRITE_BITS 64u

/* REGISTER MAP */
#define ULM_REG_ID              0x000u
#define ULM_REG_CONTROL         0x001u
#define ULM_REG_CLEAR           0x002u
#define ULM_REG_SELFTEST        0x003u
#define ULM_REG_STATUS          0x004u
#define ULM_REG_SELFTEST_RESULT 0x005u
#define ULM_REG_SCAN_STATUS     0x006u
#define ULM_REG_ORBIT_LEN       0x010u
#define ULM_REG_BC_OFFSET       0x011u
#define ULM_REG_NIBBLE_SIZE     0x012u
#define ULM_REG_AFTERGLOW_K     0x013u
#define ULM_REG_STRAY           0x014u
#define ULM_REG_GROUP_ENABLE    0x015u
#define ULM_REG_RECORD_SECTIONS 0x016u
#define ULM_REG_LE_SCAN_PORTS   0x017u
#define ULM_REG_PORT_DELAY0     0x018u
#define ULM_REG_PORT_DELAY1     0x019u
#define ULM_REG_LE_WINDOW0      0x01Au
#define ULM_REG_LE_WINDOW1      0x01Bu
#define ULM_REG_COINC_PAIR0     0x01Cu   /* pairs 0, 1 */
#define ULM_REG_COINC_PAIR1     0x01Du   /* pairs 2, 3 */
#define ULM_REG_OOT_WINDOW0     0x01Eu
#define ULM_REG_OOT_WINDOW1     0x01Fu
#define ULM_REG_CHAN_MASK(i)    (0x020u + (i))   /* i = 0..3 */
#define ULM_REG_SCAN_CONTROL    0x024u
#define ULM_REG_TEMPLATE_SELECT0 0x025u  /* groups 0..15 */
#define ULM_REG_TEMPLATE_SELECT1 0x026u  /* groups 16..31 */
#define ULM_REG_GROUP_MASK(i)   (0x030u + (i))   /* i = 0..15 */
#define ULM_REG_RF_COUNT(i)     (0x040u + (i))   /* i = 0..15 */
#define ULM_REG_EM_COUNT(code)  (0x080u + (code)) /* code = 0..63 */
#define ULM_REG_COEF_H(i)       (0x100u + (i))   /* i = 0..63 */
#define ULM_REG_COEF_GAIN(i)    (0x140u + (i))   /* i = 0..15 */
#define ULM_REG_COEF_FILL(i)    (0x200u + (i))   /* i < ULM_FILL_WORDS */
#define ULM_REG_COEF_HT(t, i)   (0x280u + 0x40u * ((t) - 1u) + (i))  /* t = 1..3, i = 0..63 */

#define ULM_NUM_RF_COUNT    16u
#define ULM_NUM_EM_COUNT    64u
#define ULM_H_WORDS         64u
#define ULM_GAIN_WORDS      16u
#define ULM_FILL_WORDS      ((ULM_NUM_SLOTS + 31u) / 32u)
#define ULM_NUM_TEMPLATES   4u    /* template 0 at COEF_H, 1..3 at COEF_HT */
#define ULM_COEF_WORDS      (ULM_NUM_TEMPLATES * ULM_H_WORDS + ULM_GAIN_WORDS + ULM_FILL_WORDS)
#define ULM_ID_VALUE        0x554C4D01u

/* RESET VALUES */
#define ULM_RST_ORBIT_LEN       ULM_NUM_SLOTS
#define ULM_RST_NIBBLE_SIZE     8u
#define ULM_RST_GROUP_ENABLE    0xFFFFFFFFu
#define ULM_RST_LE_WINDOW       0x38383838u
#define ULM_RST_RECORD_SECTIONS 0u
#define ULM_RST_SCAN_CONTROL    0u
#define ULM_RST_SCAN_STATUS     0u
#define ULM_RST_LE_SCAN_PORTS   0x000000FFu
#define ULM_RST_COINC_PAIR      0u
#define ULM_RST_OOT_WINDOW      0x07070707u   /* empty window */
#define ULM_RST_CHAN_MASK       0xFFFFFFFFu
#define ULM_RST_GROUP_MASK_EVEN 0x00F0000Fu
#define ULM_RST_GROUP_MASK_ODD  0xF0000F00u
#define ULM_RST_TEMPLATE_SELECT 0u           /* every group on template 0 */
#define ULM_RST_COEF            0u           /* COEF_H, COEF_GAIN, COEF_FILL, COEF_HT */
#define ULM_RST_STATUS          ULM_STATUS_IDLE
#define ULM_COEF_CLEAR_CYCLES   (ULM_COEF_WORDS + 16u)  /* bound of the clear after reset */

/* CONTROL, CLEAR, SELFTEST */
#define ULM_CONTROL_RUN_ENABLE  (1u << 0)
#define ULM_CLEAR_COUNTERS      (1u << 0)
#define ULM_SELFTEST_START      (1u << 0)

/* STATUS */
#define ULM_STATUS_IDLE         (1u << 0)
#define ULM_STATUS_RUN          (1u << 1)
#define ULM_STATUS_LOCKED       (1u << 2)
#define ULM_STATUS_ST_BUSY      (1u << 3)
#define ULM_STATUS_ST_DONE      (1u << 4)
#define ULM_STATUS_COEF_INIT    (1u << 5)
#define ULM_STATUS_SLOT_SHIFT(s) (6u + 2u * (s))
#define ULM_STATUS_SLOT_MASK    0x3u
#define ULM_SLOT_FREE           0u
#define ULM_SLOT_FILL           1u   /* FILL or CORRECT */
#define ULM_SLOT_READY          2u
#define ULM_SLOT_SEND           3u

/* SELFTEST_RESULT */
#define ULM_ST_FAIL_DELAY(p)    (1u << (p))
#define ULM_ST_FAIL_BANK(b)     (1u << (8u + (b)))
#define ULM_ST_FAIL_SLOT(s)     (1u << (12u + (s)))
#define ULM_ST_FAIL_COEF(c)     (1u << (14u + (c)))
#define ULM_ST_FAIL_AUX         (1u << 17)
#define ULM_ST_FAIL_SLOT_AUX(s) (1u << (18u + (s)))
#define ULM_ST_FAIL_CLASS       (1u << 20)

/* CONFIGURATION FIELDS */
#define ULM_ORBIT_LEN_MASK      0x1FFFu
#define ULM_BC_OFFSET_MASK      0xFFFu
#define ULM_NIBBLE_SIZE_MASK    0xFu
#define ULM_AFTERGLOW_K_MASK    0xFFu
#define ULM_STRAY_FRAC_SHIFT    0u
#define ULM_STRAY_FRAC_MASK     0xFFu
#define ULM_STRAY_STRIKES_SHIFT 8u
#define ULM_STRAY_STRIKES_MASK  0xFu
#define ULM_STRAY_MIN_CLEAN_SHIFT 16u
#define ULM_STRAY_MIN_CLEAN_MASK  0x3Fu
#define ULM_PORT_BYTE_SHIFT(p)  (8u * ((p) & 3u))  /* word 0 for ports 0..3, word 1 for 4..7 */
#define ULM_PORT_DELAY_MASK     0x3Fu
#define ULM_LE_FIRST_SHIFT      0u
#define ULM_LE_LAST_SHIFT       3u
#define ULM_LE_BIN_MASK         0x7u
#define ULM_OOT_FIRST_SHIFT     0u        /* OOT_WINDOW bytes, laid out as LE_WINDOW */
#define ULM_OOT_LAST_SHIFT      3u
#define ULM_SECTIONS_AUX        (1u << 0)
#define ULM_SECTIONS_BKG        (1u << 1)
#define ULM_SCAN_CONTROL_SCAN   (1u << 0)
#define ULM_LE_SCAN_PORTS_MASK  0xFFu
#define ULM_NUM_COINC           4u
#define ULM_COINC_PAIR_SHIFT(j) (16u * ((j) & 1u))  /* word 0 for pairs 0, 1, word 1 for 2, 3 */
#define ULM_COINC_A_SHIFT       0u
#define ULM_COINC_B_SHIFT       8u
#define ULM_COINC_GROUP_MASK    0x1Fu
#define ULM_HALF_SHIFT(i)       (16u * ((i) & 1u))  /* CHAN_MASK, GROUP_MASK, COEF_H, COEF_HT, COEF_GAIN */
#define ULM_TEMPLATE_SEL_SHIFT(g) (2u * ((g) & 15u))  /* word 0 for groups 0..15, word 1 for 16..31 */
#define ULM_TEMPLATE_SEL_MASK   0x3u

/* REGISTER FILE COUNTERS */
#define ULM_RFC_CMD_OPCODE       0u
#define ULM_RFC_CMD_PARITY       1u
#define ULM_RFC_CMD_RELEASE      2u
#define ULM_RFC_CMD_GUARD        3u
#define ULM_RFC_READ_BUSY        4u
#define ULM_RFC_WRITE_REFUSED    5u
#define ULM_RFC_RUN_REFUSED      6u
#define ULM_RFC_SELFTEST_REFUSED 7u
#define ULM_RFC_CFG_VOTE         8u
#define ULM_RFC_COEF_VOTE        9u
#define ULM_RFC_BAD_ADDR         10u
#define ULM_RFC_STEP_IGNORED     11u

/* EVENT CODES */
#define ULM_EV_NONE          0u
#define ULM_EV_NIB_OPEN      1u
#define ULM_EV_PORT_PARITY   2u
#define ULM_EV_PORT_TAG      3u
#define ULM_EV_BCR_EARLY     4u
#define ULM_EV_BCR_LATE      5u
#define ULM_EV_BCR_MISSING   6u
#define ULM_EV_BCR_JUMP      7u
#define ULM_EV_STROBE        8u
#define ULM_EV_HIST_SBE      9u
#define ULM_EV_HIST_DBE      10u
#define ULM_EV_HIST_POISON   11u
#define ULM_EV_EXCLUDED      12u
#define ULM_EV_SATURATED     13u
#define ULM_EV_SLOT_SBE      14u
#define ULM_EV_SLOT_DBE      15u
#define ULM_EV_COEF_LOAD     16u
#define ULM_EV_DELAY_SBE     17u
#define ULM_EV_TIMEOUT       18u
#define ULM_EV_ILLEGAL       19u
#define ULM_EV_PARITY        20u
#define ULM_EV_AUX_SBE       21u
#define ULM_EV_AUX_DBE       22u
#define ULM_EV_SCAN_OPEN     23u
#define ULM_EV_STEP_UNCERTAIN 24u
#define ULM_NUM_EV_CODES     25u

/* RECORD LAYOUT */
#define ULM_REC_MAGIC        0xA7u
#define ULM_REC_VERSION      0x2u
#define ULM_REC_FORMAT       0u
#define ULM_REC_NIBBLE       1u
#define ULM_REC_FIRST_ORB    2u
#define ULM_REC_GEOMETRY     3u
#define ULM_REC_VALID_MASK   4u
#define ULM_REC_SKIP         5u
#define ULM_REC_PEDESTAL     6u
#define ULM_REC_MAP          7u
#define ULM_REC_MAP_WORDS    10u
#define ULM_REC_SCAN         17u
#define ULM_REC_HDR_WORDS    18u
#define ULM_REC_AUX_WORDS    8u    /* per bunch, with the auxiliary section */
#define ULM_REC_BKG_WORDS    32u   /* with the background section */
#define ULM_REC_BUNCH(b)          (ULM_REC_HDR_WORDS + (b))
#define ULM_REC_UNTRUSTED(len)    (ULM_REC_HDR_WORDS + (len))
#define ULM_REC_INTEGRAL(len, g)  (ULM_REC_UNTRUSTED(len) + ((len) + 31u) / 32u + 2u * (g))
#define ULM_REC_HIT_INTEGRAL(len, g) (ULM_REC_INTEGRAL(len, g) + 1u)
#define ULM_REC_AUX(len, b)       (ULM_REC_INTEGRAL(len, 0u) + 2u * ULM_NUM_GROUPS + \
                                   ULM_REC_AUX_WORDS * (b))
/* aux and bkg are 1 when format word bit 0 or bit 1 is set, else 0 */
#define ULM_REC_BKG(len, aux, g)  (ULM_REC_AUX(len, 0u) + (aux) * ULM_REC_AUX_WORDS * (len) + (g))
#define ULM_REC_TRAILER(len, aux, bkg) (ULM_REC_BKG(len, aux, 0u) + (bkg) * ULM_REC_BKG_WORDS)
#define ULM_REC_CRC(len, aux, bkg)     (ULM_REC_TRAILER(len, aux, bkg) + 2u)
#define ULM_REC_WORDS(len, aux, bkg)   (ULM_REC_CRC(len, aux, bkg) + 1u)

/* format and geometry words */
#define ULM_FMT_MAGIC_SHIFT    24u
#define ULM_FMT_VERSION_SHIFT  20u
#define ULM_FMT_CHIP_ID_SHIFT  12u
#define ULM_FMT_CHIP_ID_MASK   0x1Fu
#define ULM_FMT_AUX            (1u << 0)
#define ULM_FMT_BKG            (1u << 1)
#define ULM_GEO_K_SHIFT        24u
#define ULM_GEO_NSIZE_SHIFT    16u
#define ULM_GEO_NSIZE_MASK     0xFu
#define ULM_GEO_LEN_MASK       0x1FFFu

/* scan word: record word 17, SCAN_STATUS and the a field of EV_SCAN_OPEN */
#define ULM_SCAN_ENABLE        (1u << 31)
#define ULM_SCAN_STEP_UNCERTAIN (1u << 30)
#define ULM_SCAN_STEP_SHIFT    0u
#define ULM_SCAN_STEP_MASK     0xFFFFu

/* bunch words */
#define ULM_BUNCH_CORR_SHIFT   16u
#define ULM_BUNCH_RAW_MASK     0xFFFFu

/* error map, word 7 */
#define ULM_MAP7_PORT_FLAGS_SHIFT 24u
#define ULM_MAP7_PORT_TAG_SHIFT   16u
#define ULM_MAP7_BCR_EARLY        (1u << 15)
#define ULM_MAP7_BCR_LATE         (1u << 14)
#define ULM_MAP7_BCR_MISSING      (1u << 13)
#define ULM_MAP7_BCR_JUMP         (1u << 12)
#define ULM_MAP7_STROBE           (1u << 11)
#define ULM_MAP7_ALL_INVALID      (1u << 10)
#define ULM_MAP7_TIMEOUT          (1u << 9)
#define ULM_MAP7_PARITY           (1u << 8)
#define ULM_MAP7_BCR_COUNT_MASK   0xFFu

/* error map, words 8 to 16 */
#define ULM_MAP_JUMP_POS     8u    /* {orbit index[31:12], bunch[11:0]} */
#define ULM_MAP_HIST_COUNT   9u    /* {dbe[31:16], sbe[15:0]} */
#define ULM_MAP_HIST_FIRST   10u
#define ULM_MAP_EXCL_COUNT   11u   /* {saturated[31:16], excluded[15:0]} */
#define ULM_MAP_EXCL_FIRST   12u
#define ULM_MAP_SLOT_COUNT   13u   /* {dbe[31:16], sbe[15:0]} */
#define ULM_MAP_SLOT_FIRST   14u
#define ULM_MAP_AUX_COUNT    15u   /* {dbe[31:16], sbe[15:0]} */
#define ULM_MAP_AUX_FIRST    16u   /* {valid[31], bunch[11:0]} */
#define ULM_MAP_POS_ORBIT_SHIFT  12u
#define ULM_MAP_FIRST_VALID      (1u << 31)
#define ULM_MAP_FIRST_PORT_SHIFT 13u
#define ULM_MAP_FIRST_PORT_MASK  0x7u
#define ULM_MAP_BUNCH_MASK       0xFFFu
#define ULM_MAP14_COEF_SHIFT     16u
#define ULM_MAP14_COEF_MASK      0xFFu
#define ULM_MAP14_AG_PARITY      (1u << 12)
#define ULM_COUNT_HIGH_SHIFT     16u
#define ULM_COUNT_LOW_MASK       0xFFFFu

/* auxiliary section, words of one bunch */
#define ULM_AUX_BIN_BITS         20u   /* bin k in bits 20k + 19 to 20k of words 0 to 4 */
#define ULM_AUX_BIN_WORDS        5u
#define ULM_AUX_COINC01          5u    /* {coinc[1][28:16], coinc[0][12:0]} */
#define ULM_AUX_COINC23          6u    /* {coinc[3][28:16], coinc[2][12:0]} */
#define ULM_AUX_COINC_SHIFT(j)   (16u * ((j) & 1u))
#define ULM_AUX_COINC_MASK       0x1FFFu
#define ULM_AUX_OOT_STATUS       7u    /* {status[31:30], oot[19:0]} */
#define ULM_AUX_OOT_MASK         0xFFFFFu
#define ULM_AUX_STATUS_SHIFT     30u
#define ULM_AUX_STATUS_MASK      0x3u
#define ULM_ECC_OK               0u
#define ULM_ECC_CORR             1u
#define ULM_ECC_UNCORR           2u
#define ULM_ECC_POISON           3u

/* trailer */
#define ULM_TRL_FIRST_VALID      (1u << 31)
#define ULM_TRL_HEADER_PARITY    (1u << 30)
#define ULM_TRL_INTEGRAL_PARITY  (1u << 29)
#define ULM_TRL_BKG_PARITY       (1u << 28)
#define ULM_INT_POISON           0xFFFFFFFFu
#define ULM_BKG_POISON           0xFFFFFFFFu

/* EV_PARITY, EV_TIMEOUT and EV_ILLEGAL event fields */
#define ULM_UNIT_ACC  0u
#define ULM_UNIT_MU   1u
#define ULM_UNIT_AG   2u
#define ULM_UNIT_FMT  3u
#define ULM_UNIT_SEQ  4u
#define ULM_UNIT_CMD  5u
#define ULM_UNIT_EM   6u
#define ULM_UNIT_AUX  7u
#define ULM_UNIT_BKG  8u
#define ULM_FMT_FIELD_HEADER     1u
#define ULM_FMT_FIELD_INTEGRAL   2u
#define ULM_FMT_FIELD_UNTRUSTED  3u
#define ULM_FMT_FIELD_SENDER     4u
#define ULM_FMT_FIELD_RECORD     5u
#define ULM_FMT_FIELD_BKG        6u
#define ULM_BKG_FIELD_ADD        1u
#define ULM_BKG_FIELD_HANDOVER   2u
#define ULM_AG_FIELD_SERIES      8u   /* index: the series, marks only bunches that took it */
#define ULM_EM_FIELD_MAP         1u

/* CRC-32 */
#define ULM_CRC_POLY_REFLECTED 0xEDB88320u
#define ULM_CRC_INIT           0xFFFFFFFFu
#define ULM_CRC_XOROUT         0xFFFFFFFFu
#define ULM_CRC_CHECK          0xCBF43926u

#endif
