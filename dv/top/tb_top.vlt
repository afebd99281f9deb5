`verilator_config

// The model mixes int, longint and packed fields on purpose; every result is compared bit for bit
lint_off -rule WIDTHEXPAND -file "*dv/env/*"
lint_off -rule WIDTHTRUNC -file "*dv/env/*"
lint_off -rule WIDTHEXPAND -file "*dv/top/tb_*"
lint_off -rule WIDTHTRUNC -file "*dv/top/tb_*"

// Class fields are read by tests, covergroups and reports that a given build may not use
lint_off -rule UNUSEDSIGNAL -file "*dv/env/*"
lint_off -rule UNUSEDPARAM -file "*dv/env/*"
lint_off -rule UNDRIVEN -file "*dv/env/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/top/tb_*"
lint_off -rule UNUSEDPARAM -file "*dv/top/tb_*"

// The macro models take 32-bit addresses and bit indices in their test hooks
lint_off -rule UNUSEDSIGNAL -file "*dv/ram/*"

// The design is linted on its own builds; this build reports on the testbench only
lint_off -file "*rtl/*"

// Tasks marked no_inline_task read and drive the module's signals. Without the marker every step task is
// copied into each caller, which made the testbench process one C++ function of 16 MB. The tests print
// the same results either way.
lint_off -rule IMPURE -file "*dv/top/tb_*"
lint_off -rule IMPURE -file "*dv/upset/tb_upset.svh"
