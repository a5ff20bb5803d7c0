#!/usr/bin/env bash
# Elaboration checks in Yosys
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

out=build/elab
mkdir -p "$out"
macros="$FLOW_HOME/platforms/asap7/verilog"
files=$(grep -v '^+incdir' rtl/kl_rtl.f | tr '\n' ' ')

# Read the design with the macros as black boxes
cat > "$out/elab.ys" <<YS
read_slang --keep-hierarchy -I rtl --top kl_top $files $macros/fakeram7_128x64.sv $macros/fakeram7_64x256.sv
hierarchy -check -top kl_top
proc
opt_clean
tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %u %u %u
check -assert
flatten
opt_clean
check -assert
stat
YS

echo "elab: reading the design in Yosys"
if ! yosys -q -l "$out/elab.log" -s "$out/elab.ys" > /dev/null; then
  echo "elab: Yosys reported a problem, last lines of $out/elab.log:"
  tail -30 "$out/elab.log"
  exit 1
fi

# Allow only the latch of the behavioral clock gate
unexpected=$(grep -v '^kl_clock_gate[/$]' "$out/latches.txt" | grep -c . || true)
if [ "$unexpected" -ne 0 ]; then
  echo "elab: unintended latches:"
  grep -v '^kl_clock_gate[/$]' "$out/latches.txt"
  exit 1
fi
echo "elab: latches only in kl_clock_gate ($(grep -c . "$out/latches.txt" || true) found)"
echo "elab: no combinational loop, undriven or multiply driven net"
echo "elab: passed"
