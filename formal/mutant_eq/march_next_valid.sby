# The harness compares every register of the two copies, next_valid_q from
# the first pass start after the reset release, so the miter is 1-inductive
# and k-induction decides it in a fixed number of solver calls. Keep the
# depth at 1, because a deeper base case only adds run time.
[options]
mode prove
multiclock on
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_march.sv kl_mbist_march_mutant.sv kl_eq_mbist_march.sv --top kl_eq_mbist_march -G CompareRegisters=1
prep -top kl_eq_mbist_march

[files]
rtl/kl_assert.svh
rtl/kl_mbist_pkg.sv
rtl/kl_mbist_march.sv
mutant/kl_mbist_march_mutant.sv
kl_eq_mbist_march.sv
