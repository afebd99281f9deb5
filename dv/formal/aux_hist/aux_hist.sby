[tasks]
ecc
prove

[options]
ecc: mode prove
prove: mode prove
prove: depth 2
multiclock off

[engines]
ecc: abc pdr
prove: smtbmc yices

[script]
ecc: read_slang -DULM_NUM_SLOTS=8 ulm_pkg.sv ulm_secded_enc.sv ulm_secded_dec.sv ulm_aux_secded_lemma.sv --top ulm_aux_secded_lemma
ecc: prep -top ulm_aux_secded_lemma
prove: read_slang -DULM_NUM_SLOTS=8 -DFORMAL ulm_pkg.sv ulm_ctx_if.sv ulm_cfg_if.sv ulm_aux_if.sv ulm_ardo_if.sv ulm_err_if.sv ulm_stat_if.sv ulm_bist_if.sv ulm_vote3.sv ulm_tmr_copy.sv ulm_tmr_reg.sv ulm_secded_abstract.sv ulm_sram_sp.sv ulm_aux_hist.sv ulm_aux_hist_checker.sv ulm_aux_hist_bind.sv ulm_aux_hist_formal.sv --top ulm_aux_hist_formal
~ecc: prep -top ulm_aux_hist_formal

[files]
../../../rtl/common/ulm_pkg.sv
../../../rtl/common/ulm_ctx_if.sv
../../../rtl/common/ulm_cfg_if.sv
../../../rtl/common/ulm_aux_if.sv
../../../rtl/common/ulm_ardo_if.sv
../../../rtl/common/ulm_err_if.sv
../../../rtl/common/ulm_stat_if.sv
../../../rtl/common/ulm_bist_if.sv
../../../rtl/common/ulm_vote3.sv
../../../rtl/common/ulm_tmr_copy.sv
../../../rtl/common/ulm_tmr_reg.sv
../../../rtl/common/ulm_secded_enc.sv
../../../rtl/common/ulm_secded_dec.sv
../../../rtl/common/ulm_sram_sp.sv
../../../rtl/aux_hist/ulm_aux_hist.sv
../../../rtl/aux_hist/ulm_aux_hist_checker.sv
../../../dv/checkers/ulm_aux_hist_bind.sv
ulm_aux_hist_formal.sv
../hist_acc/ulm_secded_abstract.sv
ulm_aux_secded_lemma.sv
