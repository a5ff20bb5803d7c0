#!/usr/bin/env bash
# Streaming-scan network gate-level runs of the flat netlist
set -uo pipefail

cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

build=build/gls_ssn
flat=build/syn/kl_ssn_top_flat
netlist=$flat/results/asap7/kl_ssn_top/base/1_2_yosys.v
timing=$flat/reports/asap7/kl_ssn_top/base/kl_floorplan_timing.rpt
test=${KL_GLS_SSN_TEST:-deterministic_all}
jobs=${KL_JOBS:-2}
test_timeout=3000
xcheck_timeout=300

log() {
  echo "gls_ssn: $*"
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
for file in rtl/kl_ssn_rtl.f rtl/kl_rtl.f dv/models.f dv/ssn/tb.f dv/ssn/tb/kl_ssn_tb.vlt; do
  if [[ ! -s $file ]]; then
    log "missing $file"
    exit 1
  fi
done
mkdir -p "$build"
start=$(date +%s)

# Synthesize when the netlist is missing or older than the RTL
reason=""
mapfile -t sources < <(grep '\.sv$' rtl/kl_ssn_rtl.f)
if [[ ! -s $netlist ]]; then
  reason="no netlist"
elif [[ -n $(find rtl/kl_ssn_rtl.f "${sources[@]}" rtl/*.svh syn/config.mk -newer "$netlist") ]]; then
  reason="the RTL is newer than the netlist"
fi
if [[ -n $reason ]]; then
  log "$reason, running make synth-ssn"
  if ! make synth-ssn; then
    log "make synth-ssn failed"
    exit 1
  fi
fi
if [[ ! -s $netlist ]]; then
  log "make synth-ssn left no netlist at $netlist"
  exit 1
fi
synth_done=$(date +%s)

# Count the cells
log "netlist $netlist"
cell_line=$(python3 syn/report.py --top kl_ssn_top --netlist "$netlist" --timing "$timing" \
  | grep "^Cells without macros")
if [[ -z $cell_line ]]; then
  log "no cell count from syn/report.py"
  exit 1
fi
log "$cell_line"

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

# List the testbench files without the network's assertion binds
# The binds reach into RTL modules of kl_ssn_top that the flat netlist does not have.
grep -v 'kl_ssn_bind_[^/]*\.sv$' dv/ssn/tb.f > "$build/tb.f"
dropped=$(grep -c 'kl_ssn_bind_[^/]*\.sv$' dv/ssn/tb.f)
log "testbench list without $dropped assertion bind files"

# Build the network testbench on the netlist
# The eight LBIST instances stay RTL, so rtl/kl_rtl.f is compiled whole. Of
# the network only the package is taken from the RTL, because the testbench
# imports it. KL_SSN_GATE_LEVEL leaves out the testbench's probes into the
# network, and not KL_GATE_LEVEL, which would drop the assertion binds of
# the LBIST RTL as well.
mapfile -t packages < <(grep '_pkg\.sv$' rtl/kl_ssn_rtl.f)
log "building the network testbench on the netlist with Verilator, $jobs jobs"
test_status=FAIL
mkdir -p "$build/obj"
if verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
  --unroll-count 400 --unroll-stmts 60000 +define+KL_SSN_GATE_LEVEL --timescale 1ps/1ps -Irtl \
  -f rtl/kl_rtl.f "${packages[@]}" "$netlist" "${verilator_cells[@]}" -f dv/models.f \
  -f "$build/tb.f" dv/ssn/tb/kl_ssn_tb.vlt --top-module kl_ssn_tb -Mdir "$build/obj" \
  -j "$jobs" > "$build/tb_build.log" 2>&1; then
  tb_built=$(date +%s)
  log "testbench built in $((tb_built - synth_done)) s"

  # Run the test from zeros
  # A random start fills the $past history of the LBIST assertions with noise,
  # and ReleaseAfterTwoEdges_A of kl_rst_sync then fails on the first core
  # edge, before any reset. From zeros every flop of the netlist with an
  # asynchronous reset still starts at 1, because its model stores QN.
  log "running $test"
  timeout "$test_timeout" "$build/obj/Vkl_ssn_tb" +test="$test" +seed=1 +verilator+rand+reset+0 \
    > "$build/$test.log" 2>&1
  code=$?
  log "$test ran for $(($(date +%s) - tb_built)) s"
  grep "^summary:\|^TEST\|^ERROR\|^MEASURE" "$build/$test.log" | head -20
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
if iverilog -g2012 -s kl_ssn_gls_xtb -o "$build/kl_ssn_gls_xtb.vvp" dv/gls/kl_ssn_gls_xtb.sv \
  "$netlist" "${icarus_cells[@]}" > "$build/xcheck_build.log" 2>&1; then

  # Run it from X
  log "running the reset checks from X"
  timeout "$xcheck_timeout" vvp -n "$build/kl_ssn_gls_xtb.vvp" > "$build/xcheck.log" 2>&1
  grep "^gls_ssn_xtb: " "$build/xcheck.log"
  summary=$(grep "^gls_ssn_xtb: [0-9]* passed, [0-9]* failed" "$build/xcheck.log")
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
