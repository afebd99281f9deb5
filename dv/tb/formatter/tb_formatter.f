+define+ULM_NUM_SLOTS=256
rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_slot_if.sv
rtl/common/ulm_fill_if.sv
rtl/common/ulm_job_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_map_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_bist_if.sv
rtl/common/ulm_rcv_if.sv
rtl/common/ulm_ardo_if.sv
rtl/common/ulm_brdo_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_secded_enc.sv
rtl/common/ulm_secded_dec.sv
rtl/common/ulm_sram_sp.sv
-f rtl/formatter/formatter.f
-f dv/ram/ram_models.f
rtl/common/ulm_reset_age.sv
rtl/formatter/ulm_formatter_checker.sv
rtl/formatter/ulm_fmt_sender_checker.sv
dv/checkers/ulm_formatter_bind.sv
dv/tb/formatter/tb_formatter.sv
