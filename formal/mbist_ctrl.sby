[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_ctrl.sv kl_fv_mbist_ctrl.sv --top kl_fv_mbist_ctrl
prep -top kl_fv_mbist_ctrl
# Clock the falling-edge input registers on the rising edge. start_i and
# mem_ack_i then reach the logic one cycle later, and since both are free
# this only shifts their sequence by a cycle.
setparam -set CLK_POLARITY 1 r:CLK_POLARITY=0

[files]
kl_mbist_pkg.sv ../build/formal/mbist_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_mbist_ctrl.sv
kl_fv_mbist_ctrl.sv
