[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_slang -DKL_NO_ASSERT -I. kl_pkg.sv kl_tables_pkg.sv kl_clock_gate.sv kl_sync.sv kl_part.sv kl_seq.sv kl_fv_abort.sv --top kl_fv_abort
prep -top kl_fv_abort
formalff -declockgate

[files]
../build/formal/kl_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_tables_pkg.sv
../rtl/kl_clock_gate.sv
../rtl/kl_sync.sv
../rtl/kl_part.sv
../rtl/kl_seq.sv
kl_fv_abort.sv
