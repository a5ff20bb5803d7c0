[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_clock_gate.sv kl_sync.sv kl_ram_sp.sv kl_mbist_extract.sv kl_mbist_collar.sv kl_mbist_ctrl.sv kl_fv_mbist_commit.sv --top kl_fv_mbist_commit
# Flatten first, so that the tied test enable folds away before the clock
# gates of the spare rows are turned into enables
prep -flatten -top kl_fv_mbist_commit
formalff -declockgate
# Clock the falling-edge input registers on the rising edge. Each input then
# reaches the logic one cycle later, and since the inputs are free this only
# shifts their sequence by a cycle.
setparam -set CLK_POLARITY 1 r:CLK_POLARITY=0

[files]
kl_mbist_pkg.sv ../build/formal/mbist_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_clock_gate.sv
../rtl/kl_sync.sv
kl_ram_sp.sv
../rtl/kl_mbist_extract.sv
../rtl/kl_mbist_collar.sv
../rtl/kl_mbist_ctrl.sv
kl_fv_mbist_commit.sv
