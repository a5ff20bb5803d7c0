# Both designs clock the falling-edge input registers on the rising edge and
# turn the spare-row clock gates into enables, as formal/mbist_collar.sby
# does, because the eqy strategies take one clock edge only. The change is
# the same in both designs.

[gold]
read_slang -DKL_NO_ASSERT -I rtl rtl/kl_mbist_pkg.sv rtl/kl_sync.sv rtl/kl_clock_gate.sv rtl/kl_ram_sp.sv rtl/kl_mbist_extract.sv rtl/kl_mbist_collar.sv dv/models/fakeram7_256x34.sv dv/models/fakeram7_2048x39.sv dv/models/fakeram7_64x256.sv kl_eq_mbist_collars.sv --top kl_eq_mbist_collars --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_64x256
prep -flatten -top kl_eq_mbist_collars
formalff -declockgate
setparam -set CLK_POLARITY 1 r:CLK_POLARITY=0

[gate]
read_slang -DKL_NO_ASSERT -I mutant/rtl mutant/rtl/kl_mbist_pkg.sv mutant/rtl/kl_sync.sv mutant/rtl/kl_clock_gate.sv mutant/rtl/kl_ram_sp.sv mutant/rtl/kl_mbist_extract.sv mutant/rtl/kl_mbist_collar.sv dv/models/fakeram7_256x34.sv dv/models/fakeram7_2048x39.sv dv/models/fakeram7_64x256.sv kl_eq_mbist_collars.sv --top kl_eq_mbist_collars --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_64x256
prep -flatten -top kl_eq_mbist_collars
formalff -declockgate
setparam -set CLK_POLARITY 1 r:CLK_POLARITY=0

# Match the ports, the registers and the macro connections only. Matching
# every named wire gives over 10,000 partitions.
[match *]
nodefault
gold-match /[^.]*/
gold-match /.*_q/
gold-match /.*\.u_ram\..*/
gold-match /.*\.macro_rdata/

# Keep each matched signal in one partition instead of one per bit
[partition *]
merge /(?!.*u_macro$)(.*)/ \1

[strategy sat]
use sat
depth 5
timeout 120

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
timeout 300
