[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DKL_NO_ASSERT -I. kl_pkg.sv kl_tables_pkg.sv kl_clock_gate.sv kl_ram_sp.sv kl_tbl_seq.sv kl_seq.sv kl_xmask.sv kl_sig.sv kl_fv_mask.sv --top kl_fv_mask
# Flatten first, so that the tied test enable folds away before the clock
# gates are turned into enables
prep -flatten -top kl_fv_mask
formalff -declockgate

[files]
../build/formal/kl_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_tables_pkg.sv
../rtl/kl_clock_gate.sv
kl_ram_sp.sv
../rtl/kl_tbl_seq.sv
../rtl/kl_seq.sv
../rtl/kl_xmask.sv
../rtl/kl_sig.sv
kl_fv_mask.sv
