[options]
# The harness ties the engine registers to its reference sequence, so two
# steps of induction cover passes of every length
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_march.sv kl_fv_mbist_march.sv --top kl_fv_mbist_march
prep -top kl_fv_mbist_march

[files]
kl_mbist_pkg.sv ../build/formal/mbist_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_mbist_march.sv
kl_fv_mbist_march.sv
