[gold]
read_slang -DULM_NUM_SLOTS=8 rtl/common/ulm_pkg.sv rtl/mu/ulm_mu_pkg.sv rtl/mu/ulm_mu_integ.sv --top ulm_mu_integ
prep -top ulm_mu_integ

[gate]
! mkdir -p build/eqy && sed '77s/g < NUM_GROUPS/g <= NUM_GROUPS/' rtl/mu/ulm_mu_integ.sv > build/eqy/M26_ulm_mu_integ.sv
! grep -q 'for (int g = 0; g <= NUM_GROUPS; g++) begin' build/eqy/M26_ulm_mu_integ.sv
read_slang -DULM_NUM_SLOTS=8 rtl/common/ulm_pkg.sv rtl/mu/ulm_mu_pkg.sv build/eqy/M26_ulm_mu_integ.sv --top ulm_mu_integ
prep -top ulm_mu_integ

[strategy sat]
use sat
depth 5
