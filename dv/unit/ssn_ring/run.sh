#!/usr/bin/env bash
# Build and run the kl_ssn_top ring testbench from the repository root
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/ssn_ring"
mkdir -p "$build" "$root/build/coverage"
cd "$root"

# Compile the C++ without optimization. The run takes seconds either way, and
# the build time bounds how fast a mutant can be judged.
echo "ssn_ring: building in build/ssn_ring"
start=$(date +%s)
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --timing --assert -Wall -j "${KL_JOBS:-2}" --timescale 1ns/1ps \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -Irtl -Idv/unit -Idv/unit/ssn_ring --top-module tb_kl_ssn_ring -Mdir "$build" -o Vtb_kl_ssn_ring \
  rtl/kl_lint.vlt dv/unit/ssn_ring/kl_ssn_ring.vlt -f rtl/kl_ssn_rtl.f \
  dv/ssn/model/kl_ssn_model_pkg.sv dv/ssn/bfm/kl_ssn_src_bfm.sv dv/ssn/bfm/kl_ssn_sink_mon.sv \
  dv/unit/ssn_tdr/kl_ssn_tdr_model.sv dv/formal/kl_ssn_ring_sva.sv dv/ssn/tb/kl_ssn_bind_ring.sv \
  dv/unit/ssn_ring/tb_kl_ssn_ring.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "ssn_ring: build failed"
  echo "0 passed, 1 failed"
  exit 1
}
echo "ssn_ring: built in $(($(date +%s) - start)) s"

echo "ssn_ring: running"
start=$(date +%s)
# Drop the simulator's own $finish notice and hold the summary back for the last line
"$build/Vtb_kl_ssn_ring" +verilator+quiet +verilator+coverage+file+build/coverage/unit_ssn_ring.dat "$@" 2>&1 |
  grep -v '^- .*Verilog \$finish$' | tee "$build/sim.log" | grep -Ev '^[0-9]+ passed, [0-9]+ failed$' || true
echo "ssn_ring: ran in $(($(date +%s) - start)) s"

# An assertion in the design stops the simulation before its summary
summary=$(tail -n 1 "$build/sim.log")
if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed$' <<<"$summary"; then
  echo "ssn_ring: simulation stopped before its summary"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
grep -Eq '^[0-9]+ passed, 0 failed$' <<<"$summary"
