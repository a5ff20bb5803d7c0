# The clock is a free input, so the reset can be released in either phase
[options]
mode prove
multiclock on
timeout 1500

[engines]
abc pdr

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_ctrl.sv kl_mbist_ctrl_mutant.sv kl_eq_mbist_ctrl.sv --top kl_eq_mbist_ctrl
prep -top kl_eq_mbist_ctrl

[files]
rtl/kl_assert.svh
rtl/kl_mbist_pkg.sv
rtl/kl_mbist_ctrl.sv
mutant/kl_mbist_ctrl_mutant.sv
kl_eq_mbist_ctrl.sv
