`verilator_config
// The afterglow reads only the raw half of a slot word.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ulm_slot_if.sv" -match "*'rdata'[31:16]*"
// Package constants are shared definitions, and not every build uses each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ulm_pkg.sv"
