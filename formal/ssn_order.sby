[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DKL_NO_ASSERT -I. kl_ssn_pkg.sv kl_sync.sv kl_rst_sync.sv kl_ssn_tdr.sv kl_ssn_node.sv kl_fv_ssn_order.sv --top kl_fv_ssn_order
prep -top kl_fv_ssn_order

[files]
../rtl/kl_assert.svh
../rtl/kl_ssn_pkg.sv
../rtl/kl_sync.sv
../rtl/kl_rst_sync.sv
../rtl/kl_ssn_tdr.sv
../rtl/kl_ssn_node.sv
kl_fv_ssn_order.sv
