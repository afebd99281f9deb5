rtl/err_mgr/ulm_err_map.sv
rtl/err_mgr/ulm_march_test.sv
rtl/err_mgr/ulm_err_mgr.sv
