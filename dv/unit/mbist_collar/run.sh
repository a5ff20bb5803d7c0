#!/usr/bin/env bash
# Build and run the kl_mbist_collar unit testbench from the repository root
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/mbist_collar"
mkdir -p "$build" "$root/build/coverage"
cd "$root"

echo "mbist_collar: building in build/mbist_collar"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -Wall -j "${KL_JOBS:-2}" --timescale 1ns/1ps \
  -Irtl -Idv/unit --top-module tb_kl_mbist_collar -Mdir "$build" -o Vtb_kl_mbist_collar \
  rtl/kl_lint.vlt rtl/kl_mbist_pkg.sv rtl/kl_sync.sv rtl/kl_clock_gate.sv rtl/kl_ram_sp.sv \
  rtl/kl_mbist_extract.sv rtl/kl_mbist_collar.sv \
  dv/unit/mbist_collar/models/fakeram7_256x34.sv dv/unit/mbist_collar/models/fakeram7_2048x39.sv \
  dv/unit/mbist_collar/models/fakeram7_64x256.sv \
  dv/unit/mbist_collar/tb_collar_env.sv dv/unit/mbist_collar/tb_kl_mbist_collar.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 1
}

echo "mbist_collar: running"
# Drop the simulator's own $finish notice so that the summary closes the output
"$build/Vtb_kl_mbist_collar" +verilator+quiet +verilator+coverage+file+build/coverage/unit_mbist_collar.dat | grep -v '^- .*Verilog \$finish$' | tee "$build/sim.log"
tail -n 1 "$build/sim.log" | grep -Eq '^[0-9]+ passed, 0 failed$'
