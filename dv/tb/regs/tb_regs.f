+define+ULM_NUM_SLOTS=256
rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_reg_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_coef_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_map_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_bist_if.sv
rtl/common/ulm_rcv_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_sram_sp.sv
-f rtl/regfile/regfile.f
-f rtl/err_mgr/err_mgr.f
rtl/common/ulm_reset_age.sv
rtl/regfile/ulm_regfile_checker.sv
rtl/regfile/ulm_coef_store_checker.sv
rtl/err_mgr/ulm_err_mgr_checker.sv
rtl/err_mgr/ulm_err_map_checker.sv
-f dv/ram/ram_models.f
dv/checkers/ulm_regs_bind.sv
dv/tb/regs/tb_regs.sv
