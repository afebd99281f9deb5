rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_bkg_if.sv
rtl/common/ulm_brdo_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
-f rtl/bkg_count/bkg_count.f
rtl/bkg_count/ulm_bkg_count_checker.sv
dv/checkers/ulm_bkg_count_bind.sv
dv/tb/bkg_count/tb_bkg_count.sv
