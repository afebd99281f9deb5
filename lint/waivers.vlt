`verilator_config
// The afterglow reads only the raw half of a slot word.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ulm_slot_if.sv" -match "*'rdata'[31:16]*"
