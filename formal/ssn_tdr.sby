[tasks]
transfer
edges

[options]
mode prove
depth 4
edges: multiclock on

[engines]
smtbmc bitwuzla

[script]
# read_slang has no global clocking, so the edge task reads the step register
# of its harness with read_verilog first
edges: read_verilog -sv -formal -DKL_FV_STEP kl_fv_ssn_tdr.sv
transfer: read_slang -DKL_NO_ASSERT -I. kl_ssn_pkg.sv kl_sync.sv kl_rst_sync.sv kl_ssn_tdr.sv kl_fv_ssn_tdr.sv --top kl_fv_ssn_tdr
edges: read_slang -DKL_NO_ASSERT -DKL_FV_EDGES -I. kl_ssn_pkg.sv kl_sync.sv kl_rst_sync.sv kl_ssn_tdr.sv kl_fv_ssn_tdr.sv --top kl_fv_ssn_tdr
prep -top kl_fv_ssn_tdr

[files]
../rtl/kl_assert.svh
../rtl/kl_ssn_pkg.sv
../rtl/kl_sync.sv
../rtl/kl_rst_sync.sv
../rtl/kl_ssn_tdr.sv
kl_fv_ssn_tdr.sv
