`verilator_config

// Tasks marked no_inline_task read and drive the module's signals. Without the marker every task is
// copied into each caller, which gave 72 MB of C++ against 10 MB with it, and a build four times as long.
lint_off -rule IMPURE -file "*dv/tb/regs/tb_regs.sv"
