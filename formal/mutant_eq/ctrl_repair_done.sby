# The ctrl task compares the controller ports, repair_done_o only from the
# first rising edge after the reset release. The regs task shows that the
# register block cannot see repair_done_i before that edge.
[tasks]
ctrl
regs

[options]
mode prove
multiclock on
timeout 1500

[engines]
abc pdr

[script]
ctrl: read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_ctrl.sv kl_mbist_ctrl_mutant.sv kl_eq_mbist_ctrl.sv --top kl_eq_mbist_ctrl -G RepairDoneAfterRelease=1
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
