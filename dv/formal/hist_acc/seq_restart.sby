[tasks]
bmc_any
prove_zero
prove_any

[options]
bmc_any: mode bmc
bmc_any: depth 240
prove_zero: mode prove
prove_zero: depth 2
prove_any: mode prove
prove_any: depth 2
multiclock off

[engines]
bmc_any: abc bmc3
prove_zero: smtbmc yices
prove_any: smtbmc yices

[script]
bmc_any: read_slang -DULM_NUM_SLOTS=8 -DFORMAL -DULM_SEQ_STEADY ulm_pkg.sv ulm_fast_if.sv ulm_cfg_if.sv ulm_ctx_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_orbit_phase.sv ulm_orbit_scan.sv ulm_orbit_seq.sv ulm_seq_restart_formal.sv --top ulm_seq_restart_formal
prove_zero: read_slang -DULM_NUM_SLOTS=8 -DFORMAL -G ANY_OFFSET=0 ulm_pkg.sv ulm_fast_if.sv ulm_cfg_if.sv ulm_ctx_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_orbit_phase.sv ulm_orbit_scan.sv ulm_orbit_seq.sv ulm_seq_restart_formal.sv --top ulm_seq_restart_formal
prove_any: read_slang -DULM_NUM_SLOTS=8 -DFORMAL ulm_pkg.sv ulm_fast_if.sv ulm_cfg_if.sv ulm_ctx_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_orbit_phase.sv ulm_orbit_scan.sv ulm_orbit_seq.sv ulm_seq_restart_formal.sv --top ulm_seq_restart_formal
prep -top ulm_seq_restart_formal

[files]
../../../rtl/common/ulm_pkg.sv
../../../rtl/common/ulm_fast_if.sv
../../../rtl/common/ulm_cfg_if.sv
../../../rtl/common/ulm_ctx_if.sv
../../../rtl/common/ulm_err_if.sv
../../../rtl/common/ulm_stat_if.sv
../../../rtl/common/ulm_vote3.sv
../../../rtl/common/ulm_tmr_copy.sv
../../../rtl/common/ulm_tmr_reg.sv
../../../rtl/orbit_seq/ulm_orbit_phase.sv
../../../rtl/orbit_seq/ulm_orbit_scan.sv
../../../rtl/orbit_seq/ulm_orbit_seq.sv
ulm_seq_restart_formal.sv
