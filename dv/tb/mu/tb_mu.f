+incdir+dv/tb/mu_log
rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_fast_if.sv
rtl/common/ulm_reg_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_pdat_if.sv
rtl/common/ulm_grp_if.sv
rtl/common/ulm_rdo_if.sv
rtl/common/ulm_slot_if.sv
rtl/common/ulm_cls_if.sv
rtl/common/ulm_fill_if.sv
rtl/common/ulm_job_if.sv
rtl/common/ulm_coef_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_map_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_bist_if.sv
rtl/common/ulm_rcv_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_secded_enc.sv
rtl/common/ulm_secded_dec.sv
rtl/common/ulm_sram_sp.sv
-f dv/ram/ram_models.f
-f rtl/mu/mu.f
rtl/common/ulm_reset_age.sv
rtl/mu/ulm_mu_checker.sv
rtl/mu/ulm_mu_fifo_checker.sv
rtl/mu/ulm_mu_events_checker.sv
rtl/mu/ulm_mu_integ_checker.sv
rtl/mu/ulm_mu_bunch_checker.sv
dv/checkers/ulm_mu_bind.sv
dv/tb/mu/tb_mu.sv
