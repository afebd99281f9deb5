+define+ULM_NUM_SLOTS=8
rtl/common/ulm_pkg.sv
rtl/common/ulm_fast_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
-f rtl/orbit_seq/orbit_seq.f
rtl/common/ulm_reset_age.sv
rtl/orbit_seq/ulm_orbit_seq_checker.sv
dv/checkers/ulm_orbit_seq_bind.sv
dv/formal/hist_acc/ulm_seq_restart_formal.sv
dv/formal/hist_acc/tb_seq_restart_formal.sv
