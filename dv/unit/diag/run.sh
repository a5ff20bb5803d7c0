#!/usr/bin/env bash
# Build and run the kl_diag unit testbench in Verilator and Icarus
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/xmask/diag"
mkdir -p "${build}" "${root}/build/coverage"
cd "${root}"

sources=(rtl/kl_pkg.sv rtl/kl_clock_gate.sv rtl/kl_ram_sp.sv rtl/kl_tbl_seq.sv dv/models/fakeram7_128x64.sv
  dv/models/fakeram7_64x256.sv rtl/kl_diag.sv dv/unit/diag/tb_kl_diag.sv)

# Verilator runs the assertions
echo "run.sh: building tb_kl_diag with Verilator in build/xmask/diag"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -Wall -Wno-fatal -Irtl -Idv/unit \
  --top-module tb_kl_diag --Mdir "${build}/obj" -o tb_kl_diag "${sources[@]}" \
  > "${build}/build.log" 2>&1 || {
  tail -40 "${build}/build.log"
  echo "run.sh: Verilator build failed"
  echo "0 passed, 1 failed"
  exit 1
}
echo "run.sh: running in Verilator"
"${build}/obj/tb_kl_diag" +verilator+coverage+file+build/coverage/unit_diag.dat | tee "${build}/sim_verilator.log"

# Icarus runs the same bench four-state
echo "run.sh: building tb_kl_diag with Icarus"
iverilog -g2012 -DKL_NO_ASSERT -Irtl -Idv/unit -s tb_kl_diag -o "${build}/tb_kl_diag.vvp" \
  "${sources[@]}" > "${build}/build_icarus.log" 2>&1 || {
  grep -v "sorry: constant selects" "${build}/build_icarus.log" | tail -40
  echo "run.sh: Icarus build failed"
  echo "0 passed, 1 failed"
  exit 1
}
echo "run.sh: running in Icarus"
vvp -n "${build}/tb_kl_diag.vvp" | tee "${build}/sim_icarus.log"

# Add up both simulators
total_passed=0
total_failed=0
for log in "${build}/sim_verilator.log" "${build}/sim_icarus.log"; do
  if ! grep -q "tb_kl_diag: PASS" "${log}"; then
    total_failed=$((total_failed + 1))
  fi
  line="$(grep -E '^[0-9]+ passed, [0-9]+ failed' "${log}" | tail -1 || true)"
  if [[ -z "${line}" ]]; then
    total_failed=$((total_failed + 1))
    continue
  fi
  total_passed=$((total_passed + $(echo "${line}" | awk '{print $1}')))
  total_failed=$((total_failed + $(echo "${line}" | awk '{print $3}')))
done
echo "run.sh: both simulators done"
echo "${total_passed} passed, ${total_failed} failed"
[[ "${total_failed}" -eq 0 ]]
