#!/usr/bin/env bash
# Build and run the kl_seq unit testbench from the repository root
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/seq"
mkdir -p "$build" "$root/build/coverage"
cd "$root"

echo "seq: building in build/seq"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -j "${KL_JOBS:-2}" --timescale 1ns/1ps \
  -Irtl -Idv/unit --top-module tb_kl_seq -Mdir "$build" -o Vtb_kl_seq \
  rtl/kl_pkg.sv rtl/kl_clock_gate.sv rtl/kl_seq.sv dv/unit/seq/tb_kl_seq.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 1
}

echo "seq: running"
# Drop the simulator's own $finish notice so that the summary closes the output
"$build/Vtb_kl_seq" +verilator+quiet +verilator+coverage+file+build/coverage/unit_seq.dat | grep -v '^- .*Verilog \$finish$' | tee "$build/sim.log"
tail -n 1 "$build/sim.log" | grep -Eq '^[0-9]+ passed, 0 failed$'
