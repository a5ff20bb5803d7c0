#!/usr/bin/env bash
# Icarus build of the four-state harness
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/../.."
out=${1:?usage: build.sh <output.vvp> [sample logic file]}
logic=${2:-dv/tb/kl_sample_logic.sv}
build=build/xtb
translated=$build/kl_xtb_translated.v

# Modules that Icarus 13 cannot read, taken through Yosys instead
translate="kl_regs_file:u_regs.u_file kl_cmd_cdc:u_regs.u_cmd_cdc kl_tdr:u_regs.u_tdr kl_sig:u_sig"
pattern=$(echo "$translate" | sed 's/:[^ ]*//g; s/ /\\|/g')
mapfile -t rtl < <(grep -v '^+incdir' rtl/kl_rtl.f)
mapfile -t models < dv/models.f
mkdir -p "$build"

# Translate once per RTL change
if [[ ! -s $translated ]] || [[ -n $(find rtl -newer "$translated" -name '*.sv*') ]]; then
  echo "build.sh: translating ${translate// /, } with Yosys"
  {
    echo "read_slang --keep-hierarchy -DKL_NO_ASSERT -Irtl ${rtl[*]} ${models[*]} --top kl_top"
    echo "hierarchy -top kl_top"
    echo "proc"
    keep=""
    for entry in $translate; do
      name=${entry%%:*}
      echo "rename $name\$kl_top.${entry#*:} $name"
      keep="$keep $name $name %M"
    done
    echo "select -set keep $keep %ci*"
    echo "select @keep"
    echo "write_verilog -noattr -selected $translated.tmp"
  } > "$build/kl_xtb_translate.ys"
  yosys -q -l "$build/translate.log" -s "$build/kl_xtb_translate.ys"
  mv "$translated.tmp" "$translated"
fi

# Compile, leaving out the translated sources
native=()
for file in "${rtl[@]}"; do
  grep -q "/\($pattern\)\.sv$" <<< "$file" || native+=("$file")
done
iverilog -g2012 -DKL_NO_ASSERT -Irtl -s kl_xtb -o "$out" "${native[@]}" "$translated" \
  "${models[@]}" dv/tb/kl_sample_circuit.sv "$logic" dv/xtb/kl_xtb.sv 2>&1 |
  grep -v "sorry: constant selects in always_\|sorry: Case unique" || true
[[ -s $out ]]
