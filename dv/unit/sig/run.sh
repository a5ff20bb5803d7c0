#!/usr/bin/env bash
# Build and run the kl_sig unit testbench, then recompute its signatures with galois
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/prpg/sig"
mkdir -p "${build}" "${root}/build/coverage"
cd "${root}"

sources=(rtl/kl_pkg.sv rtl/kl_tables_pkg.sv rtl/kl_clock_gate.sv rtl/kl_sig.sv dv/unit/sig/tb_kl_sig.sv)

echo "run.sh: building tb_kl_sig with Verilator in build/prpg/sig"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -Wall -Wno-fatal -Irtl -Idv/unit \
  --top-module tb_kl_sig --Mdir "${build}/obj" -o tb_kl_sig "${sources[@]}" \
  > "${build}/build.log" 2>&1 || {
  tail -40 "${build}/build.log"
  echo "run.sh: Verilator build failed"
  echo "0 passed, 1 failed"
  exit 1
}

echo "run.sh: running in Verilator"
"${build}/obj/tb_kl_sig" +verilator+coverage+file+build/coverage/unit_sig.dat +trace="${build}/sig_trace.txt" | tee "${build}/sim.log"
if grep -q -E "FAIL|Assertion failed|assertion .* failed" "${build}/sim.log"; then
  echo "run.sh: simulation reported a failure"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "run.sh: checking the trace"
python3 dv/unit/sig/check_sig.py "${build}/sig_trace.txt"
