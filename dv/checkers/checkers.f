rtl/common/ulm_reset_age.sv
rtl/hist_acc/ulm_hist_acc_checker.sv
rtl/hist_acc/ulm_hist_bank_checker.sv
rtl/cmd_rx/ulm_cmd_rx_checker.sv
dv/checkers/ulm_cmd_rx_bind.sv
rtl/orbit_seq/ulm_orbit_seq_checker.sv
dv/checkers/ulm_orbit_seq_bind.sv
rtl/regfile/ulm_regfile_checker.sv
rtl/regfile/ulm_coef_store_checker.sv
rtl/err_mgr/ulm_err_mgr_checker.sv
rtl/err_mgr/ulm_err_map_checker.sv
dv/checkers/ulm_regs_bind.sv
rtl/port_rx/ulm_port_rx_checker.sv
rtl/group_reduce/ulm_group_reduce_checker.sv
rtl/mu/ulm_mu_checker.sv
rtl/mu/ulm_mu_fifo_checker.sv
rtl/mu/ulm_mu_events_checker.sv
rtl/mu/ulm_mu_integ_checker.sv
rtl/mu/ulm_mu_bunch_checker.sv
rtl/afterglow/ulm_afterglow_checker.sv
rtl/formatter/ulm_formatter_checker.sv
rtl/formatter/ulm_fmt_sender_checker.sv
dv/checkers/ulm_mu_bind.sv
dv/checkers/ulm_afterglow_bind.sv
dv/checkers/ulm_ports_bind.sv
dv/checkers/ulm_formatter_bind.sv
dv/checkers/ulm_hist_acc_bind.sv
rtl/aux_hist/ulm_aux_hist_checker.sv
dv/checkers/ulm_aux_hist_bind.sv
rtl/aux_hist/ulm_aux_claim_checker.sv
dv/checkers/ulm_aux_claim_bind.sv
rtl/bkg_count/ulm_bkg_count_checker.sv
dv/checkers/ulm_bkg_count_bind.sv
