#!/usr/bin/env bash
# Elaboration checks in Yosys
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

macros="$FLOW_HOME/platforms/asap7/verilog"
status=0

# Read one block with its macros as black boxes and check its structure
check_block() {
  local top=$1 list=$2
  shift 2
  local out="build/elab/${top}"
  local files
  mkdir -p "$out"
  files=$(grep -v '^+incdir' "$list" | tr '\n' ' ')

  cat > "$out/elab.ys" <<YS
read_slang --keep-hierarchy -I rtl --top $top $files $*
hierarchy -check -top $top
proc
opt_clean
tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %u %u %u
check -assert
flatten
opt_clean
check -assert
stat
YS

  echo "elab: reading $top in Yosys"
  if ! yosys -q -l "$out/elab.log" -s "$out/elab.ys" > /dev/null; then
    echo "elab: Yosys reported a problem in $top, last lines of $out/elab.log:"
    tail -30 "$out/elab.log"
    return 1
  fi

  # Allow only the latch of the behavioral clock gate
  local unexpected
  unexpected=$(grep -v '^kl_clock_gate[/$]' "$out/latches.txt" | grep -c . || true)
  if [ "$unexpected" -ne 0 ]; then
    echo "elab: unintended latches in $top:"
    grep -v '^kl_clock_gate[/$]' "$out/latches.txt"
    return 1
  fi
  echo "elab: $top has latches only in kl_clock_gate ($(grep -c . "$out/latches.txt" || true) found)"
  echo "elab: $top has no combinational loop, undriven or multiply driven net"
}

check_block kl_top rtl/kl_rtl.f "$macros/fakeram7_128x64.sv" "$macros/fakeram7_64x256.sv" || status=1
check_block kl_mbist_top rtl/kl_mbist_rtl.f syn/fakeram7_shells.sv \
  "$macros/fakeram7_64x256.sv" || status=1
check_block kl_ssn_top rtl/kl_ssn_rtl.f || status=1

if [ "$status" -eq 0 ]; then
  echo "elab: passed"
else
  echo "elab: FAILED"
fi
exit "$status"
