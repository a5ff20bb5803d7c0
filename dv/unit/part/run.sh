#!/usr/bin/env bash
# Build and run the kl_part unit testbench from the repository root
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/part"
mkdir -p "$build" "$root/build/coverage"
cd "$root"

echo "part: building in build/part"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -Wall -j "${KL_JOBS:-2}" --timescale 1ns/1ps \
  -Irtl -Idv/unit --top-module tb_kl_part -Mdir "$build" -o Vtb_kl_part \
  rtl/kl_lint.vlt rtl/kl_pkg.sv rtl/kl_tables_pkg.sv rtl/kl_sync.sv rtl/kl_part.sv \
  dv/unit/part/tb_kl_part.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 1
}

echo "part: running"
# Drop the simulator's own $finish notice so that the summary closes the output
"$build/Vtb_kl_part" +verilator+quiet +verilator+coverage+file+build/coverage/unit_part.dat | grep -v '^- .*Verilog \$finish$' | tee "$build/sim.log"
tail -n 1 "$build/sim.log" | grep -Eq '^[0-9]+ passed, 0 failed$'
