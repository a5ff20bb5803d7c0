[options]
# The harness also holds the sub-analyzer properties inside the analysis,
# so two steps of induction close the proof
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -DKL_NO_ASSERT -I. kl_mbist_pkg.sv kl_mbist_bira_sub.sv kl_mbist_bira.sv kl_fv_mbist_bira.sv --top kl_fv_mbist_bira
prep -top kl_fv_mbist_bira

[files]
kl_mbist_pkg.sv ../build/formal/mbist_pkg.sv
../rtl/kl_assert.svh
../rtl/kl_mbist_bira_sub.sv
../rtl/kl_mbist_bira.sv
kl_fv_mbist_bira.sv
