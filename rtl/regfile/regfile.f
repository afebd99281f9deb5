rtl/regfile/ulm_regfile_config.sv
rtl/regfile/ulm_coef_store.sv
rtl/regfile/ulm_regfile.sv
