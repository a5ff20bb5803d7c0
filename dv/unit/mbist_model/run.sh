#!/usr/bin/env bash
# Build and run the memory BIST model self-test from the repository root
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/mbist_model"
mkdir -p "$build"
cd "$root"

echo "mbist_model: building in build/mbist_model"
verilator --binary --timing --assert -Wall -j "${KL_JOBS:-2}" --timescale 1ns/1ps \
  -Irtl -Idv/unit --top-module tb_kl_mbist_model -Mdir "$build" -o Vtb_kl_mbist_model \
  rtl/kl_lint.vlt dv/unit/mbist_model/kl_mbist_model.vlt rtl/kl_mbist_pkg.sv \
  dv/mbist/models/kl_mbist_fault_pkg.sv dv/mbist/models/kl_mbist_fault_ram.sv \
  dv/mbist/models/fakeram7_64x256.sv dv/mbist/model/kl_mbist_model_pkg.sv \
  dv/mbist/model/kl_mbist_solver_pkg.sv dv/unit/mbist_model/tb_kl_mbist_model.sv \
  >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 1
}

echo "mbist_model: running"
# Drop the simulator's own $finish notice so that the summary closes the output
"$build/Vtb_kl_mbist_model" +verilator+quiet | grep -v '^- .*Verilog \$finish$' | tee "$build/sim.log"
tail -n 1 "$build/sim.log" | grep -Eq '^[0-9]+ passed, 0 failed$'
