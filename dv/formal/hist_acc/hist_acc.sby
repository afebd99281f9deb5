[tasks]
ecc
control
data
bmc

[options]
ecc: mode prove
control: mode prove
control: depth 1
data: mode prove
data: depth 1
bmc: mode bmc
bmc: depth 24
multiclock off

[engines]
ecc: abc pdr
control: smtbmc yices
data: smtbmc yices
bmc: smtbmc yices

[script]
ecc: read_slang -DULM_NUM_SLOTS=8 ulm_pkg.sv ulm_secded_enc.sv ulm_secded_dec.sv ulm_secded_lemma.sv --top ulm_secded_lemma
ecc: prep -top ulm_secded_lemma
control: read_slang -DULM_NUM_SLOTS=8 -DFORMAL -DULM_PROOF_CONTROL ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_grp_if.sv ulm_rdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_bist_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_secded_enc.sv ulm_secded_dec.sv ulm_sram_sp.sv ulm_hist_bank.sv ulm_hist_acc.sv ulm_hist_acc_checker.sv ulm_hist_bank_checker.sv ulm_hist_acc_bind.sv ulm_hist_acc_formal.sv --top ulm_hist_acc_formal
data: read_slang -DULM_NUM_SLOTS=8 -DFORMAL -DULM_PROOF_DATA ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_grp_if.sv ulm_rdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_bist_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_secded_abstract.sv ulm_sram_sp.sv ulm_hist_bank.sv ulm_hist_acc.sv ulm_hist_acc_checker.sv ulm_hist_bank_checker.sv ulm_hist_acc_bind.sv ulm_hist_acc_formal.sv --top ulm_hist_acc_formal
bmc: read_slang -DULM_NUM_SLOTS=8 -DFORMAL ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_grp_if.sv ulm_rdo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_bist_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_secded_enc.sv ulm_secded_dec.sv ulm_sram_sp.sv ulm_hist_bank.sv ulm_hist_acc.sv ulm_hist_acc_checker.sv ulm_hist_bank_checker.sv ulm_hist_acc_bind.sv ulm_hist_acc_formal.sv --top ulm_hist_acc_formal
~ecc: prep -top ulm_hist_acc_formal

[files]
../../../rtl/common/ulm_pkg.sv
../../../rtl/common/ulm_ctx_if.sv
../../../rtl/common/ulm_cfg_if.sv
../../../rtl/common/ulm_grp_if.sv
../../../rtl/common/ulm_rdo_if.sv
../../../rtl/common/ulm_err_if.sv
../../../rtl/common/ulm_stat_if.sv
../../../rtl/common/ulm_bist_if.sv
../../../rtl/common/ulm_vote3.sv
../../../rtl/common/ulm_tmr_copy.sv
../../../rtl/common/ulm_tmr_reg.sv
../../../rtl/common/ulm_secded_enc.sv
../../../rtl/common/ulm_secded_dec.sv
../../../rtl/common/ulm_sram_sp.sv
../../../rtl/hist_acc/ulm_hist_bank.sv
../../../rtl/hist_acc/ulm_hist_acc.sv
../../../rtl/hist_acc/ulm_hist_acc_checker.sv
../../../rtl/hist_acc/ulm_hist_bank_checker.sv
../../../dv/checkers/ulm_hist_acc_bind.sv
ulm_hist_acc_formal.sv
ulm_secded_abstract.sv
ulm_secded_lemma.sv
