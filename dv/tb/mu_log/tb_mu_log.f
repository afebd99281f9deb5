+incdir+dv/tb/mu_log
rtl/common/ulm_pkg.sv
rtl/mu/ulm_mu_log_table_pkg.sv
rtl/mu/ulm_mu_log.sv
dv/tb/mu_log/tb_mu_log.sv
