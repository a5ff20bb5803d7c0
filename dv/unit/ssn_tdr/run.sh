#!/usr/bin/env bash
# Build and run the kl_ssn_tdr unit testbench from the repository root
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/ssn_tdr"
mkdir -p "$build" "$root/build/coverage"
cd "$root"

echo "ssn_tdr: building in build/ssn_tdr"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --timing --assert -Wall -j "${KL_JOBS:-2}" --timescale 1ns/1ps \
  -Irtl -Idv/unit --top-module tb_kl_ssn_tdr -Mdir "$build" -o Vtb_kl_ssn_tdr \
  rtl/kl_lint.vlt rtl/kl_ssn_pkg.sv rtl/kl_ssn_tdr.sv \
  dv/formal/kl_ssn_tdr_sva.sv dv/ssn/tb/kl_ssn_bind_tdr.sv \
  dv/unit/ssn_tdr/kl_ssn_tdr_model.sv dv/unit/ssn_tdr/tb_kl_ssn_tdr.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 1
}

echo "ssn_tdr: running"
# Drop the simulator's own $finish notice so that the summary closes the output
"$build/Vtb_kl_ssn_tdr" +verilator+quiet +verilator+coverage+file+build/coverage/unit_ssn_tdr.dat | grep -v '^- .*Verilog \$finish$' | tee "$build/sim.log"
tail -n 1 "$build/sim.log" | grep -Eq '^[0-9]+ passed, 0 failed$'
