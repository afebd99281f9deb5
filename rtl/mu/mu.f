rtl/mu/ulm_mu.sv
