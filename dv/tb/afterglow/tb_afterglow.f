+define+ULM_NUM_SLOTS=4096
rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_job_if.sv
rtl/common/ulm_coef_if.sv
rtl/common/ulm_slot_if.sv
rtl/common/ulm_cls_if.sv
rtl/common/ulm_bist_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_rcv_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_secded_enc.sv
rtl/common/ulm_secded_dec.sv
rtl/common/ulm_sram_sp.sv
-f dv/ram/ram_models.f
-f rtl/afterglow/afterglow.f
rtl/common/ulm_reset_age.sv
rtl/afterglow/ulm_afterglow_checker.sv
dv/checkers/ulm_afterglow_bind.sv
dv/tb/afterglow/tb_afterglow.sv
