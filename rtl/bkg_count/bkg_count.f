rtl/bkg_count/ulm_bkg_count.sv
