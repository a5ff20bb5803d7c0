[options]
mode prove
multiclock on
timeout 1500

[engines]
abc pdr

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_march.sv kl_mbist_march_mutant.sv kl_eq_mbist_march.sv --top kl_eq_mbist_march
prep -top kl_eq_mbist_march

[files]
rtl/kl_assert.svh
rtl/kl_mbist_pkg.sv
rtl/kl_mbist_march.sv
mutant/kl_mbist_march_mutant.sv
kl_eq_mbist_march.sv
