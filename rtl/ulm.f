rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_fast_if.sv
rtl/common/ulm_reg_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_pdat_if.sv
rtl/common/ulm_grp_if.sv
rtl/common/ulm_aux_if.sv
rtl/common/ulm_ardo_if.sv
rtl/common/ulm_bkg_if.sv
rtl/common/ulm_brdo_if.sv
rtl/common/ulm_rdo_if.sv
rtl/common/ulm_slot_if.sv
rtl/common/ulm_fill_if.sv
rtl/common/ulm_job_if.sv
rtl/common/ulm_coef_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_map_if.sv
rtl/common/ulm_stat_if.sv
rtl/common/ulm_bist_if.sv
rtl/common/ulm_rcv_if.sv
rtl/common/ulm_cls_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_secded_enc.sv
rtl/common/ulm_secded_dec.sv
rtl/common/ulm_sram_sp.sv
-f rtl/cmd_rx/cmd_rx.f
-f rtl/orbit_seq/orbit_seq.f
-f rtl/regfile/regfile.f
-f rtl/port_rx/port_rx.f
-f rtl/group_reduce/group_reduce.f
-f rtl/hist_acc/hist_acc.f
-f rtl/aux_hist/aux_hist.f
-f rtl/bkg_count/bkg_count.f
-f rtl/mu/mu.f
-f rtl/afterglow/afterglow.f
-f rtl/formatter/formatter.f
-f rtl/err_mgr/err_mgr.f
rtl/top/ulm_top.sv
