rtl/hist_acc/ulm_hist_acc.sv
