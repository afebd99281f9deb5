rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_cfg_if.sv
rtl/common/ulm_pdat_if.sv
rtl/common/ulm_grp_if.sv
rtl/common/ulm_aux_if.sv
rtl/common/ulm_bkg_if.sv
rtl/common/ulm_err_if.sv
rtl/common/ulm_bist_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_sram_sp.sv
-f rtl/port_rx/port_rx.f
-f rtl/group_reduce/group_reduce.f
-f dv/ram/ram_models.f
rtl/common/ulm_reset_age.sv
rtl/port_rx/ulm_port_rx_checker.sv
rtl/group_reduce/ulm_group_reduce_checker.sv
dv/checkers/ulm_ports_bind.sv
dv/tb/ports/tb_ports.sv
