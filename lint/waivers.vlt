`verilator_config
// The afterglow reads only the raw half of a slot word.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ulm_slot_if.sv" -match "*'rdata'[31:16]*"
// Package constants are shared definitions, and not every build uses each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ulm_pkg.sv"
// The group counts carry the whole crossing context, and the accumulator reads only what it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ulm_grp_if.sv" -match "*'ctx'*"
// At 256 slots a record slot holds 256 words and reads only the low bunch bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ulm_slot_if.sv" -match "*'addr'[11:8]*"
