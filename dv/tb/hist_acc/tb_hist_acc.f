rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_grp_if.sv
rtl/common/ulm_rdo_if.sv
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
-f rtl/hist_acc/hist_acc.f
rtl/hist_acc/ulm_hist_acc_checker.sv
rtl/hist_acc/ulm_hist_bank_checker.sv
dv/checkers/ulm_hist_acc_bind.sv
dv/tb/hist_acc/tb_hist_acc.sv
