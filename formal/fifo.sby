[options]
mode bmc
depth 18

[engines]
smtbmc yices

[script]
read_slang -DKL_NO_ASSERT -I. kl_pkg.sv kl_tables_pkg.sv kl_clock_gate.sv kl_ram_sp.sv kl_prpg.sv kl_fv_fifo.sv --top kl_fv_fifo
prep -top kl_fv_fifo
formalff -declockgate

[files]
../build/formal/kl_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_tables_pkg.sv
../rtl/kl_clock_gate.sv
kl_ram_sp.sv
../rtl/kl_prpg.sv
kl_fv_fifo.sv
