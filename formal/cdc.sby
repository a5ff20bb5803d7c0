[options]
mode bmc
depth 58
multiclock on

[engines]
smtbmc yices

[script]
read_slang -DKL_NO_ASSERT -I. kl_pkg.sv kl_regs_pkg.sv kl_clock_gate.sv kl_sync.sv kl_rst_sync.sv kl_cmd_cdc.sv kl_tdr.sv kl_fv_cdc.sv --top kl_fv_cdc
prep -top kl_fv_cdc

[files]
../build/formal/kl_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_regs_pkg.sv
../rtl/kl_clock_gate.sv
../rtl/kl_sync.sv
../rtl/kl_rst_sync.sv
../rtl/kl_cmd_cdc.sv
../rtl/kl_tdr.sv
kl_fv_cdc.sv
