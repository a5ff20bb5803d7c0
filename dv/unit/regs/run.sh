#!/usr/bin/env bash
# Build and run the kl_regs unit testbench from the repository root
set -euo pipefail

build=build/regs
mkdir -p "$build" build/coverage
echo "regs: building"
verilator --binary --coverage-line --coverage-user dv/tb/kl_coverage.vlt --output-groups 0 --timing --assert -j "${KL_JOBS:-2}" -CFLAGS -O1 --output-split 3000 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --timescale 1ps/1ps \
  -Irtl -Idv/unit -Idv/unit/regs \
  --top-module tb_kl_regs --Mdir "$build/obj" -o tb_kl_regs \
  rtl/kl_pkg.sv rtl/kl_tables_pkg.sv rtl/kl_regs_pkg.sv rtl/kl_sync.sv rtl/kl_clock_gate.sv \
  rtl/kl_regs_apb.sv rtl/kl_arbiter.sv rtl/kl_regs_file.sv \
  rtl/kl_tdr.sv rtl/kl_cmd_cdc.sv rtl/kl_regs.sv \
  dv/unit/regs/tb_kl_regs.sv > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
echo "regs: running"
"$build/obj/tb_kl_regs" +verilator+coverage+file+build/coverage/unit_regs.dat | tee "$build/run.log"
grep -q " 0 failed" "$build/run.log"
