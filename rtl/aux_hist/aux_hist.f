rtl/aux_hist/ulm_aux_hist.sv
