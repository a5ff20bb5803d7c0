[tasks]
rows2_ios2
rows1_ios1
rows1_ios0

[options]
mode prove

[engines]
abc pdr

[script]
rows2_ios2: read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_clock_gate.sv kl_sync.sv kl_ram_sp.sv kl_mbist_extract.sv kl_mbist_collar.sv kl_fv_mbist_collar.sv --top kl_fv_mbist_collar
rows1_ios1: read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_clock_gate.sv kl_sync.sv kl_ram_sp.sv kl_mbist_extract.sv kl_mbist_collar.sv kl_fv_mbist_collar.sv --top kl_fv_mbist_collar -G Words=2 -G DataBits=7 -G SpareRows=1 -G SpareIos=1
rows1_ios0: read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_clock_gate.sv kl_sync.sv kl_ram_sp.sv kl_mbist_extract.sv kl_mbist_collar.sv kl_fv_mbist_collar.sv --top kl_fv_mbist_collar -G DataBits=8 -G SpareRows=1 -G SpareIos=0
# Flatten first, so that the tied test enable folds away before the clock
# gates of the spare rows are turned into enables
prep -flatten -top kl_fv_mbist_collar
formalff -declockgate
# Clock the falling-edge input registers on the rising edge. Each functional
# input then reaches the logic one cycle later, and since the inputs are free
# this only shifts their sequence by a cycle.
setparam -set CLK_POLARITY 1 r:CLK_POLARITY=0

[files]
kl_mbist_pkg.sv ../build/formal/mbist_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_clock_gate.sv
../rtl/kl_sync.sv
kl_ram_sp.sv
../rtl/kl_mbist_extract.sv
../rtl/kl_mbist_collar.sv
kl_fv_mbist_collar.sv
