rtl/port_rx/ulm_port_rx.sv
