rtl/cmd_rx/ulm_cmd_fast_dec.sv
rtl/cmd_rx/ulm_cmd_rx.sv
