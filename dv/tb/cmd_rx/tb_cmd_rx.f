rtl/common/ulm_pkg.sv
rtl/common/ulm_ctx_if.sv
rtl/common/ulm_fast_if.sv
rtl/common/ulm_reg_if.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
-f rtl/cmd_rx/cmd_rx.f
rtl/common/ulm_reset_age.sv
rtl/cmd_rx/ulm_cmd_rx_checker.sv
dv/checkers/ulm_cmd_rx_bind.sv
dv/tb/cmd_rx/tb_cmd_rx_regs.sv
dv/tb/cmd_rx/tb_cmd_rx.sv
