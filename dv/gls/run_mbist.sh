#!/usr/bin/env bash
# Memory BIST gate-level runs of the flat netlist
set -uo pipefail

cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

build=build/gls_mbist
flat=build/syn/kl_mbist_top_flat
netlist=$flat/results/asap7/kl_mbist_top/base/1_2_yosys.v
timing=$flat/reports/asap7/kl_mbist_top/base/kl_floorplan_timing.rpt
test=${KL_GLS_MBIST_TEST:-repair_cell_row}
jobs=${KL_JOBS:-2}
test_timeout=1500
xcheck_timeout=300

log() {
  echo "gls_mbist: $*"
}

# Check the tools and the cell models
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
for tool in verilator iverilog vvp python3 timeout; do
  if ! command -v "$tool" > /dev/null; then
    log "$tool is not on PATH"
    exit 1
  fi
done
shopt -s nullglob
library=("$cells"/*RVT*.v)
sequential_library=("$cells"/*SEQ_RVT*.v)
shopt -u nullglob
if [[ ${#library[@]} -eq 0 || ${#sequential_library[@]} -eq 0 || ! -s $cells/empty.v ]]; then
  log "no ASAP7 cell models in $cells"
  exit 1
fi

# Icarus takes every library model, Verilator the flops and clock gate of dv/gls
icarus_cells=("${library[@]}" "$cells/empty.v")
verilator_cells=(dv/gls/kl_gls_cells.v "$cells/empty.v")
for file in "${library[@]}"; do
  [[ $file == *SEQ_RVT* ]] || verilator_cells+=("$file")
done

# Icarus cannot compile the fault-injecting macro models of the testbench, so
# the reset check uses the plain models, whose words and read data start at X.
icarus_rams=(dv/models/fakeram7_256x34.sv dv/models/fakeram7_2048x39.sv dv/models/fakeram7_64x256.sv)
for file in "${icarus_rams[@]}" dv/mbist/tb.f rtl/kl_mbist_rtl.f; do
  if [[ ! -s $file ]]; then
    log "missing $file"
    exit 1
  fi
done
mkdir -p "$build"
start=$(date +%s)

# Synthesize when the netlist is missing or older than the RTL
reason=""
mapfile -t sources < <(grep '\.sv$' rtl/kl_mbist_rtl.f)
if [[ ! -s $netlist ]]; then
  reason="no netlist"
elif [[ -n $(find rtl/kl_mbist_rtl.f "${sources[@]}" rtl/*.svh syn/config.mk -newer "$netlist") ]]; then
  reason="the RTL is newer than the netlist"
fi
if [[ -n $reason ]]; then
  log "$reason, running make synth-mbist"
  if ! make synth-mbist; then
    log "make synth-mbist failed"
    exit 1
  fi
fi
if [[ ! -s $netlist ]]; then
  log "make synth-mbist left no netlist at $netlist"
  exit 1
fi
synth_done=$(date +%s)

# Count the cells
log "netlist $netlist"
cell_line=$(python3 syn/report.py --top kl_mbist_top --netlist "$netlist" --timing "$timing" \
  | grep "^Cells without macros")
if [[ -z $cell_line ]]; then
  log "no cell count from syn/report.py"
  exit 1
fi
log "$cell_line, $(grep -c '^ *fakeram7_[0-9x]* ' "$netlist") RAM macros"

# Check that Verilator has a model of every sequential cell in the netlist
used=$(grep -o '^ *[A-Za-z0-9]*_ASAP7_75t_R ' "$netlist" | tr -d ' ' | sort -u)
sequential=$(grep -ho '^module [A-Za-z0-9]*_ASAP7_75t_R' "${sequential_library[@]}" | cut -d' ' -f2 | sort -u)
modeled=$(grep -o '^module [A-Za-z0-9]*_ASAP7_75t_R' dv/gls/kl_gls_cells.v | cut -d' ' -f2 | sort -u)
missing=$(comm -12 <(echo "$used") <(echo "$sequential") | comm -23 - <(echo "$modeled"))
if [[ -n $missing ]]; then
  log "no Verilator model in dv/gls/kl_gls_cells.v for $(paste -sd " " <<< "$missing")"
  exit 1
fi
log "sequential cells: $(comm -12 <(echo "$used") <(echo "$sequential") | paste -sd ' ')"

# List the testbench files without the cover points
# The cover points bind into RTL modules that the netlist does not have.
grep -v 'kl_mbist_cover\.sv$' dv/mbist/tb.f > "$build/tb.f"

# Build the memory BIST testbench on the netlist
# Only the package is taken from the RTL, because the testbench imports it.
mapfile -t packages < <(grep '_pkg\.sv$' rtl/kl_mbist_rtl.f)
log "building the memory BIST testbench on the netlist with Verilator"
test_status=FAIL
mkdir -p "$build/obj"
if verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
  +define+KL_GATE_LEVEL --timescale 1ps/1ps -Irtl -Idv/mbist/tests "${packages[@]}" "$netlist" \
  "${verilator_cells[@]}" -f "$build/tb.f" --top-module kl_mbist_tb -Mdir "$build/obj" \
  -j "$jobs" > "$build/tb_build.log" 2>&1; then
  tb_built=$(date +%s)
  log "testbench built in $((tb_built - synth_done)) s"

  # Run the test from a random initial state
  log "running $test"
  timeout "$test_timeout" "$build/obj/Vkl_mbist_tb" +test="$test" +seed=1 +verilator+rand+reset+2 \
    > "$build/$test.log" 2>&1
  code=$?
  log "$test ran for $(($(date +%s) - tb_built)) s"
  grep "^summary:\|^TEST\|^ERROR" "$build/$test.log" | head -20
  if [[ $code -eq 0 ]] && grep -q "^TEST PASSED" "$build/$test.log" \
    && ! grep -q "TEST FAILED" "$build/$test.log"; then
    test_status=PASS
  elif [[ $code -eq 124 ]]; then
    log "$test reached the limit of $test_timeout s"
  else
    log "$test failed with exit code $code, see $build/$test.log"
  fi
else
  tail -30 "$build/tb_build.log"
  log "testbench build failed, see $build/tb_build.log"
fi
test_done=$(date +%s)

# Build the reset harness on the netlist with Icarus
log "building the reset harness with Icarus"
xcheck_status=FAIL
if iverilog -g2012 -s kl_mbist_gls_xtb -o "$build/kl_mbist_gls_xtb.vvp" dv/gls/kl_mbist_gls_xtb.sv \
  "$netlist" "${icarus_cells[@]}" "${icarus_rams[@]}" > "$build/xcheck_build.log" 2>&1; then

  # Run it from X
  log "running the reset checks from X"
  timeout "$xcheck_timeout" vvp -n "$build/kl_mbist_gls_xtb.vvp" > "$build/xcheck.log" 2>&1
  grep "^gls_mbist_xtb: " "$build/xcheck.log"
  summary=$(grep "^gls_mbist_xtb: [0-9]* passed, [0-9]* failed" "$build/xcheck.log")
  if [[ -z $summary ]]; then
    log "the reset harness ended without its summary, see $build/xcheck.log"
  elif [[ $summary =~ ([0-9]+)\ passed,\ 0\ failed && ${BASH_REMATCH[1]} -gt 0 ]]; then
    xcheck_status=PASS
  fi
else
  tail -30 "$build/xcheck_build.log"
  log "reset harness build failed, see $build/xcheck_build.log"
fi
end=$(date +%s)

# Summarize
log "netlist ready in $((synth_done - start)) s"
log "$test $test_status in $((test_done - synth_done)) s"
log "reset from X $xcheck_status in $((end - test_done)) s"
log "total $((end - start)) s"
[[ $test_status == PASS && $xcheck_status == PASS ]]
