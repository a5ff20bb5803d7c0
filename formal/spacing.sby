[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DKL_NO_ASSERT -I. kl_pkg.sv kl_tables_pkg.sv kl_clock_gate.sv kl_seq.sv kl_fv_spacing.sv --top kl_fv_spacing
prep -top kl_fv_spacing
formalff -declockgate

[files]
../build/formal/kl_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_tables_pkg.sv
../rtl/kl_clock_gate.sv
../rtl/kl_seq.sv
kl_fv_spacing.sv
