`ifndef ULM_FAULT_PATHS_SVH
`define ULM_FAULT_PATHS_SVH

// RAM WRAPPER INSTANCES
`define ULM_HIST_BANK0 tb_top.dut.u_hist_acc.g_bank[0].u_bank.u_ram
`define ULM_HIST_BANK1 tb_top.dut.u_hist_acc.g_bank[1].u_bank.u_ram
`define ULM_HIST_BANK2 tb_top.dut.u_hist_acc.g_bank[2].u_bank.u_ram
`define ULM_HIST_BANK3 tb_top.dut.u_hist_acc.g_bank[3].u_bank.u_ram
`define ULM_COEF_COPY0 tb_top.dut.u_regfile.u_coef.g_copy[0].u_ram
`define ULM_COEF_COPY1 tb_top.dut.u_regfile.u_coef.g_copy[1].u_ram
`define ULM_COEF_COPY2 tb_top.dut.u_regfile.u_coef.g_copy[2].u_ram
`define ULM_SLOT0 tb_top.dut.u_formatter.g_slot[0].u_ram.u_ram
`define ULM_SLOT1 tb_top.dut.u_formatter.g_slot[1].u_ram.u_ram
`define ULM_AUX_RAM tb_top.dut.u_aux_hist.u_ram
`define ULM_SLOT_AUX0 tb_top.dut.u_formatter.g_slot[0].u_aux_ram
`define ULM_SLOT_AUX1 tb_top.dut.u_formatter.g_slot[1].u_aux_ram
`define ULM_PORT_LINE(port) tb_top.dut.u_port_rx.g_line[port].u_line

// MACRO CORES INSIDE THE WRAPPER
// A histogram bank is fakeram_256x128 in rows of 256 words. A coefficient copy is fakeram7_256x32 in
// rows of 256 words in every build, and the words struck lie in row 0, whose array is written directly
// where a test holds a bit against the scrubber.
`define ULM_HIST_CORE(bank, row) bank.g_macro.g_row[row].g_col[0].g_k2.u_macro.u_core
`define ULM_COEF_CORE(copy) copy.g_macro.g_row[0].g_col[0].g_k0.u_macro.u_core
`define ULM_COEF_FF(copy) `ULM_COEF_CORE(copy).mem
// A delay line is one fakeram7_64x256 in every build.
// The auxiliary histogram and the slot auxiliary RAMs are fakeram7_256x256 in rows of 256 words,
// each word an ulm_aux_word_t.
`define ULM_AUX_CORE(ram, row) ram.g_macro.g_row[row].g_col[0].g_k4.u_macro.u_core
`define ULM_LINE_CORE(line) line.g_macro.g_row[0].g_col[0].g_k3.u_macro.u_core

// AFTERGLOW CLASS RAM
// NUM_SLOTS words of 96 bits in fakeram_256x128 rows of 256 words, one word per bunch
`define ULM_AG_CLASS_RAM tb_top.dut.u_afterglow.u_class.u_ram
`define ULM_AG_CLASS_CORE(row) `ULM_AG_CLASS_RAM.g_macro.g_row[row].g_col[0].g_k2.u_macro.u_core

// PROCESSING UNITS, whose bound checkers are paused while a struck nibble is dropped
`define ULM_MU_UNIT tb_top.dut.u_mu
`define ULM_AG_UNIT tb_top.dut.u_afterglow
`define ULM_FMT_UNIT tb_top.dut.u_formatter
`define ULM_RF_UNIT tb_top.dut.u_regfile
`define ULM_ACC_UNIT tb_top.dut.u_hist_acc
`define ULM_AUX_UNIT tb_top.dut.u_aux_hist

// UNIT BOUNDARIES WATCHED OR HELD BY THE FAULT TESTS
`define ULM_RDO tb_top.dut.rdo
`define ULM_JOB tb_top.dut.job
`define ULM_RDO_VALID tb_top.dut.rdo.valid
`define ULM_RDO_DONE tb_top.dut.rdo.done
`define ULM_COEF_AG_ACK tb_top.dut.coef_ag.ack
`define ULM_JOB_DONE tb_top.dut.job.done
`define ULM_AG_ELAPSED tb_top.dut.u_afterglow.u_guard.elapsed
`define ULM_FMT_BOUND_PAUSE tb_top.dut.u_formatter.rcv_hold
`define ULM_FMT_FAULT tb_top.dut.rcv_fmt.fault
`define ULM_AG_RCV tb_top.dut.rcv_ag
`define ULM_ERR_AG tb_top.dut.err_ag
`define ULM_SLOT_AG tb_top.dut.slot_ag
`define ULM_CLS tb_top.dut.cls

// PROCESSING STATE REGISTERS
// One flipped bit of each must give an encoding that its unit finds unreachable.
`define ULM_MU_STATE tb_top.dut.u_mu.control
`define ULM_AG_STATE tb_top.dut.u_afterglow.state_q
`define ULM_SLOT_STATE(slot) tb_top.dut.u_formatter.slot_state[slot]
`define ULM_SENDER_STATE tb_top.dut.u_formatter.u_sender.section
`define ULM_SENDER_COUNTER tb_top.dut.u_formatter.u_sender.idx

// WORKING STATE WITH PARITY
// A slot integral is word 2g (mu) or 2g + 1 (hit) of group g, as in the record.
`define ULM_MU_INTEGRAL(group) tb_top.dut.u_mu.u_integ.mu_low[group]
`define ULM_MU_GAIN(group) tb_top.dut.u_mu.u_gains.gains[group]
`define ULM_COEF_HANDSHAKE tb_top.dut.u_regfile.u_coef.handshake
`define ULM_COEF_HANDSHAKE_COPY(copy) tb_top.dut.u_regfile.u_coef.u_handshake.g_copy[copy].u_copy.state
`define ULM_AG_HISTORY(index) `ULM_AG_SERIES_HISTORY(0, index)
`define ULM_AG_SERIES_HISTORY(series, index) tb_top.dut.u_afterglow.g_series[series].u_datapath.hist_q[index]
`define ULM_AG_SERIES_RING(series, lane) tb_top.dut.u_afterglow.g_series[series].u_datapath.g_lane[lane].u_lane.ring_q
`define ULM_AG_PEDESTAL_SUM tb_top.dut.u_afterglow.pedestal_sum_q
`define ULM_AG_PEDESTAL_COPY tb_top.dut.u_afterglow.u_pedestal_copy.sum_q
`define ULM_SLOT_SKIP(slot) tb_top.dut.u_formatter.u_fields.slot_skip[slot]
`define ULM_SLOT_INTEGRAL(slot, word) tb_top.dut.u_formatter.u_fields.slot_integral[slot][word]
`define ULM_SLOT_BITMAP_BIT(slot, bunch) tb_top.dut.u_formatter.u_fields.untrusted_bits[slot][(bunch)/32][(bunch)%32]

// BACKGROUND SUMS WITH PARITY
// A counter bank takes the nibbles whose tag has bit 0 equal to its index. A record slot holds the sums
// handed over with its tag.
`define ULM_BKG_SUM(bank, group) tb_top.dut.u_bkg_count.sum[bank][group]
`define ULM_BKG_PARITY(bank, group) tb_top.dut.u_bkg_count.sum_parity[bank][group]
`define ULM_SLOT_BKG_SUM(slot, group) tb_top.dut.u_formatter.bkg_sum[slot][group]
`define ULM_SLOT_BKG_PARITY(slot, group) tb_top.dut.u_formatter.bkg_parity[slot][group]

// One bit flipped in place
`define ULM_FLIP(target, bit_index) target[bit_index] = ~target[bit_index]

`endif
