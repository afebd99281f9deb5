// Idle and status bits of the units, and the counter read port of the error manager.
interface ulm_stat_if;
  import ulm_pkg::*;

  logic seq_idle;            // run stopped at an orbit start
  logic seq_locked;          // phase counter locked to the strobe
  logic seq_run;             // run active
  ulm_scan_word_t seq_scan;  // scan word of the running nibble, or of the next one outside a run
  logic seq_step_outside;    // pulse, a scan step acted outside a run
  logic acc_idle;            // no crossing or readout in flight
  logic aux_idle;            // auxiliary histogram: no crossing, readout or event in flight
  logic bkg_idle;            // background counters: no crossing, hand-over or event in flight
  logic mu_idle;
  logic ag_idle;
  logic ag_reload;           // afterglow unit reading the templates of a correction
  logic fmt_idle;            // both slots FREE, nothing being sent
  logic [2*NUM_REC_SLOTS-1:0] fmt_slot_state;
  logic em_selftest_busy;
  logic em_selftest_done;
  logic [31:0] em_selftest_fail;
  logic [5:0] cnt_addr;
  logic [31:0] cnt_data;     // combinational from cnt_addr

  modport seq(output seq_idle, output seq_locked, output seq_run, output seq_scan,
              output seq_step_outside);
  modport acc(output acc_idle);
  modport aux(output aux_idle);
  modport bkg(output bkg_idle);
  modport mu(output mu_idle);
  modport ag(output ag_idle, output ag_reload);
  modport fmt(output fmt_idle, output fmt_slot_state);
  modport em(output em_selftest_busy, output em_selftest_done, output em_selftest_fail,
             input cnt_addr, output cnt_data);
  modport rf(input seq_idle, input seq_locked, input seq_run, input seq_scan, input seq_step_outside,
             input acc_idle, input aux_idle, input bkg_idle, input mu_idle, input ag_idle, input ag_reload, input fmt_idle,
             input fmt_slot_state, input em_selftest_busy, input em_selftest_done,
             input em_selftest_fail, output cnt_addr, input cnt_data);
endinterface
