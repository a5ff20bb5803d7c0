#!/usr/bin/env bash
# Build and run the kl_prpg unit testbench in Verilator
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/prpg"
mkdir -p "${build}" "${root}/build/coverage"
cd "${root}"

sources=(rtl/kl_pkg.sv rtl/kl_tables_pkg.sv rtl/kl_clock_gate.sv rtl/kl_ram_sp.sv dv/models/fakeram7_128x64.sv
  dv/models/fakeram7_64x256.sv rtl/kl_prpg.sv dv/unit/prpg/tb_kl_prpg.sv)

echo "run.sh: building tb_kl_prpg with Verilator in build/prpg"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -Wall -Wno-fatal -Irtl -Idv/unit \
  --top-module tb_kl_prpg --Mdir "${build}/obj" -o tb_kl_prpg "${sources[@]}" \
  > "${build}/build.log" 2>&1 || {
  tail -40 "${build}/build.log"
  echo "run.sh: Verilator build failed"
  echo "0 passed, 1 failed"
  exit 1
}

echo "run.sh: running in Verilator"
"${build}/obj/tb_kl_prpg" +verilator+coverage+file+build/coverage/unit_prpg.dat | tee "${build}/sim.log"
if grep -q -E "assertion .* failed|Assertion failed" "${build}/sim.log" \
  || ! grep -q "tb_kl_prpg: PASS" "${build}/sim.log"; then
  echo "run.sh: kl_prpg unit check failed"
  exit 1
fi
