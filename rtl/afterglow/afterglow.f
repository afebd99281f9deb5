rtl/afterglow/ulm_afterglow.sv
