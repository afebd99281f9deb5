rtl/hist_acc/ulm_hist_bank.sv
rtl/hist_acc/ulm_hist_acc.sv
