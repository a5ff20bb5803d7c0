# The clock is a free input, so the reset can be released in either phase.
# The harness compares every register of the two copies, ack_q from the first
# falling edge after the release and ack_seen_q from the rising edge after
# that, so the miter is 1-inductive and k-induction decides it in a fixed
# number of solver calls. Keep the depth at 1, because a deeper base case
# only adds run time.
[options]
mode prove
multiclock on
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_ctrl.sv kl_mbist_ctrl_mutant.sv kl_eq_mbist_ctrl.sv --top kl_eq_mbist_ctrl -G CompareRegisters=1 -G AckAfterFall=1
prep -top kl_eq_mbist_ctrl

[files]
rtl/kl_assert.svh
rtl/kl_mbist_pkg.sv
rtl/kl_mbist_ctrl.sv
mutant/kl_mbist_ctrl_mutant.sv
kl_eq_mbist_ctrl.sv
