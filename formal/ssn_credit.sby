[tasks]
prove
split
cover

[options]
prove: mode prove
prove: depth 4
split: mode prove
split: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
# Both nodes in group 0, or in groups 0 and 1 for the split task
~split: read_slang -DKL_NO_ASSERT -I. --blackboxed-module kl_ssn_tdr kl_ssn_pkg.sv kl_ssn_host_src.sv kl_ssn_host.sv kl_ssn_tdr.sv kl_ssn_node.sv kl_fv_ssn_ring.sv kl_fv_ssn_credit.sv --top kl_fv_ssn_credit
split: read_slang -DKL_NO_ASSERT -I. --blackboxed-module kl_ssn_tdr kl_ssn_pkg.sv kl_ssn_host_src.sv kl_ssn_host.sv kl_ssn_tdr.sv kl_ssn_node.sv kl_fv_ssn_ring.sv kl_fv_ssn_credit.sv --top kl_fv_ssn_credit -G Group1=1
# Cut every TDR engine, so that its outputs are free within the
# assumptions of the ring harness
cutpoint -blackbox
prep -top kl_fv_ssn_credit

[files]
../rtl/kl_assert.svh
../rtl/kl_ssn_pkg.sv
../rtl/kl_ssn_host_src.sv
../rtl/kl_ssn_host.sv
../rtl/kl_ssn_tdr.sv
../rtl/kl_ssn_node.sv
kl_fv_ssn_ring.sv
kl_fv_ssn_credit.sv
