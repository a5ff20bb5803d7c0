# The node's touch flag feeds only the pass-through assertion, which
# KL_NO_ASSERT leaves out, so both designs keep the same logic.

[gold]
read_slang -DKL_NO_ASSERT -I rtl rtl/kl_ssn_pkg.sv rtl/kl_ssn_tdr.sv rtl/kl_ssn_node.sv --top kl_ssn_node
prep -flatten -top kl_ssn_node

[gate]
read_slang -DKL_NO_ASSERT -I mutant/rtl mutant/rtl/kl_ssn_pkg.sv mutant/rtl/kl_ssn_tdr.sv mutant/rtl/kl_ssn_node.sv --top kl_ssn_node
prep -flatten -top kl_ssn_node

# Match the ports and the registers
[match *]
nodefault
gold-match /[^.]*/
gold-match /.*_q/

[partition *]
merge /(.*)/ \1

[strategy sat]
use sat
depth 5
timeout 120
