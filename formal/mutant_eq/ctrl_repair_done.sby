# The ctrl task compares the controller ports, repair_done_o only from the
# first rising edge after the reset release. The regs task shows that the
# register block cannot see repair_done_i before that edge.
# Both harnesses also compare every register of the two copies, so the
# miters are 1-inductive and k-induction decides them in a fixed number of
# solver calls. Keep the depth at 1, because a deeper base case only adds
# run time.
[tasks]
ctrl
regs

[options]
mode prove
multiclock on
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
ctrl: read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_ctrl.sv kl_mbist_ctrl_mutant.sv kl_eq_mbist_ctrl.sv --top kl_eq_mbist_ctrl -G RepairDoneAfterRelease=1 -G CompareRegisters=1
ctrl: prep -top kl_eq_mbist_ctrl
regs: read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_regs.sv kl_eq_mbist_regs.sv --top kl_eq_mbist_regs
regs: prep -top kl_eq_mbist_regs

[files]
rtl/kl_assert.svh
rtl/kl_mbist_pkg.sv
rtl/kl_mbist_ctrl.sv
rtl/kl_mbist_regs.sv
mutant/kl_mbist_ctrl_mutant.sv
kl_eq_mbist_ctrl.sv
kl_eq_mbist_regs.sv
