[tasks]
control
data0
data1
data2
data3

[options]
control: mode prove
control: depth 1
data0: mode prove
data0: depth 1
data1: mode prove
data1: depth 1
data2: mode prove
data2: depth 1
data3: mode prove
data3: depth 1
multiclock off

[engines]
control: smtbmc yices
data0: smtbmc yices
data1: smtbmc yices
data2: smtbmc yices
data3: smtbmc yices

[script]
control: read_slang -DFORMAL -DULM_PROOF_CONTROL ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_bkg_if.sv ulm_brdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_bkg_count.sv ulm_bkg_count_checker.sv ulm_bkg_count_bind.sv ulm_bkg_count_formal.sv --top ulm_bkg_count_formal
data0: read_slang -DFORMAL -DULM_PROOF_DATA -DULM_PROOF_QUARTER=0 ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_bkg_if.sv ulm_brdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_bkg_count.sv ulm_bkg_count_checker.sv ulm_bkg_count_bind.sv ulm_bkg_count_formal.sv --top ulm_bkg_count_formal
data1: read_slang -DFORMAL -DULM_PROOF_DATA -DULM_PROOF_QUARTER=1 ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_bkg_if.sv ulm_brdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_bkg_count.sv ulm_bkg_count_checker.sv ulm_bkg_count_bind.sv ulm_bkg_count_formal.sv --top ulm_bkg_count_formal
data2: read_slang -DFORMAL -DULM_PROOF_DATA -DULM_PROOF_QUARTER=2 ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_bkg_if.sv ulm_brdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_bkg_count.sv ulm_bkg_count_checker.sv ulm_bkg_count_bind.sv ulm_bkg_count_formal.sv --top ulm_bkg_count_formal
data3: read_slang -DFORMAL -DULM_PROOF_DATA -DULM_PROOF_QUARTER=3 ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_bkg_if.sv ulm_brdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_bkg_count.sv ulm_bkg_count_checker.sv ulm_bkg_count_bind.sv ulm_bkg_count_formal.sv --top ulm_bkg_count_formal
prep -top ulm_bkg_count_formal

[files]
../../../rtl/common/ulm_pkg.sv
../../../rtl/common/ulm_ctx_if.sv
../../../rtl/common/ulm_cfg_if.sv
../../../rtl/common/ulm_bkg_if.sv
../../../rtl/common/ulm_brdo_if.sv
../../../rtl/common/ulm_err_if.sv
../../../rtl/common/ulm_stat_if.sv
../../../rtl/common/ulm_vote3.sv
../../../rtl/common/ulm_tmr_copy.sv
../../../rtl/common/ulm_tmr_reg.sv
../../../rtl/bkg_count/ulm_bkg_count.sv
../../../rtl/bkg_count/ulm_bkg_count_checker.sv
../../../dv/checkers/ulm_bkg_count_bind.sv
ulm_bkg_count_formal.sv
