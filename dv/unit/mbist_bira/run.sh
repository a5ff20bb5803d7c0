#!/usr/bin/env bash
# Build and run the kl_mbist_bira unit testbench from the repository root
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/mbist_bira"
mkdir -p "$build" "$root/build/coverage"
cd "$root"

echo "mbist_bira: building in build/mbist_bira"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -Wall -j "${KL_JOBS:-2}" --timescale 1ns/1ps \
  -Irtl -Idv/unit --top-module tb_kl_mbist_bira -Mdir "$build" -o Vtb_kl_mbist_bira \
  rtl/kl_lint.vlt rtl/kl_mbist_pkg.sv rtl/kl_mbist_bira_sub.sv rtl/kl_mbist_bira.sv \
  dv/unit/mbist_bira/tb_kl_mbist_bira.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 1
}

echo "mbist_bira: running"
# Drop the simulator's own $finish notice so that the summary closes the output
"$build/Vtb_kl_mbist_bira" +verilator+quiet +verilator+coverage+file+build/coverage/unit_mbist_bira.dat | grep -v '^- .*Verilog \$finish$' | tee "$build/sim.log"
tail -n 1 "$build/sim.log" | grep -Eq '^[0-9]+ passed, 0 failed$'
