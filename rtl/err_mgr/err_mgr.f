rtl/err_mgr/ulm_err_mgr.sv
