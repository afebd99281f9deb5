rtl/mu/ulm_mu_log_table_pkg.sv
rtl/mu/ulm_mu_pkg.sv
rtl/mu/ulm_mu_parity_reg.sv
rtl/mu/ulm_mu_guard.sv
rtl/mu/ulm_mu_gains.sv
rtl/mu/ulm_mu_fifo.sv
rtl/mu/ulm_mu_mult.sv
rtl/mu/ulm_mu_events.sv
rtl/mu/ulm_mu_log.sv
rtl/mu/ulm_mu_lane.sv
rtl/mu/ulm_mu_bunch.sv
rtl/mu/ulm_mu_integ.sv
rtl/mu/ulm_mu_check_reg.sv
rtl/mu/ulm_mu_front.sv
rtl/mu/ulm_mu_stray.sv
rtl/mu/ulm_mu.sv
