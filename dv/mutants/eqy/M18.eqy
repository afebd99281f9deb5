[gold]
read_slang -DULM_NUM_SLOTS=8 rtl/common/ulm_pkg.sv rtl/common/ulm_vote3.sv rtl/common/ulm_tmr_copy.sv rtl/common/ulm_tmr_reg.sv rtl/mu/ulm_mu_pkg.sv rtl/mu/ulm_mu_stray.sv --top ulm_mu_stray
prep -top ulm_mu_stray

[gate]
! mkdir -p build/eqy && sed '151s/g < NUM_GROUPS/g <= NUM_GROUPS/' rtl/mu/ulm_mu_stray.sv > build/eqy/M18_ulm_mu_stray.sv
! grep -q 'for (int g = 0; g <= NUM_GROUPS; g++) begin' build/eqy/M18_ulm_mu_stray.sv
read_slang -DULM_NUM_SLOTS=8 rtl/common/ulm_pkg.sv rtl/common/ulm_vote3.sv rtl/common/ulm_tmr_copy.sv rtl/common/ulm_tmr_reg.sv rtl/mu/ulm_mu_pkg.sv build/eqy/M18_ulm_mu_stray.sv --top ulm_mu_stray
prep -top ulm_mu_stray

[strategy sby]
use sby
depth 5
engine abc pdr
