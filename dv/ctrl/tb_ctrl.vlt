`verilator_config

// Tasks marked no_inline_task read and drive the module's signals. Without the marker every step task is
// copied into each caller, which made the testbench process one C++ function of 10 MB. The tests print
// the same results either way.
lint_off -rule IMPURE -file "*dv/ctrl/tb_ctrl.sv"
