ulm_pkg.sv
ulm_ctx_if.sv
ulm_fast_if.sv
ulm_reg_if.sv
ulm_vote3.sv
ulm_tmr_copy.sv
ulm_tmr_reg.sv
ulm_cmd_fast_dec.sv
ulm_cmd_rx.sv
ulm_cmd_stream.sv
ulm_cmd_rx_formal.sv
--top ulm_cmd_rx_formal
