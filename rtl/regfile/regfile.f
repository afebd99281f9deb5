rtl/regfile/ulm_regfile.sv
