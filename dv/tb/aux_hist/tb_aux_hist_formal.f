+define+ULM_NUM_SLOTS=8
rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_aux_if.sv
rtl/common/ulm_ardo_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_bist_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_secded_enc.sv
rtl/common/ulm_secded_dec.sv
rtl/common/ulm_sram_sp.sv
-f dv/ram/ram_models.f
-f rtl/aux_hist/aux_hist.f
rtl/aux_hist/ulm_aux_hist_checker.sv
dv/checkers/ulm_aux_hist_bind.sv
dv/formal/aux_hist/ulm_aux_hist_formal.sv
dv/tb/aux_hist/tb_aux_hist_formal.sv
