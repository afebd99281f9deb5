rtl/common/ulm_pkg.sv
rtl/common/ulm_vote3.sv
rtl/common/ulm_tmr_copy.sv
rtl/common/ulm_tmr_reg.sv
rtl/common/ulm_secded_enc.sv
rtl/common/ulm_secded_dec.sv
rtl/common/ulm_sram_sp.sv
-f dv/ram/ram_models.f
dv/tb/common/tb_common.sv
