rtl/cmd_rx/ulm_cmd_rx.sv
