#!/usr/bin/env bash
# Gate-level runs of the flat netlist
set -uo pipefail

cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

build=build/gls
flat=build/syn/kl_top_flat
netlist=$flat/results/asap7/kl_top/base/1_2_yosys.v
timing=$flat/reports/asap7/kl_top/base/kl_floorplan_timing.rpt
jobs=${KL_JOBS:-2}
smoke_timeout=1500
xcheck_timeout=300

log() {
  echo "gls: $*"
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

# Icarus takes every library model, Verilator its own flops and clock gates
icarus_cells=("${library[@]}" "$cells/empty.v")
verilator_cells=(dv/gls/kl_gls_cells.v "$cells/empty.v")
for file in "${library[@]}"; do
  [[ $file == *SEQ_RVT* ]] || verilator_cells+=("$file")
done
mapfile -t rams < dv/models.f
mkdir -p "$build"
start=$(date +%s)

# Synthesize when the netlist is missing or older than the RTL
reason=""
if [[ ! -s $netlist ]]; then
  reason="no netlist"
elif [[ -n $(find rtl syn/config.mk -newer "$netlist" -type f) ]]; then
  reason="the RTL is newer than the netlist"
fi
if [[ -n $reason ]]; then
  log "$reason, running make synth"
  if ! make synth; then
    log "make synth failed"
    exit 1
  fi
fi
if [[ ! -s $netlist ]]; then
  log "make synth left no netlist at $netlist"
  exit 1
fi
synth_done=$(date +%s)

# Count the cells
log "netlist $netlist"
cell_line=$(python3 syn/report.py --top kl_top --netlist "$netlist" --timing "$timing" \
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

# Build the top-level testbench on the netlist
# Only the packages are taken from the RTL, because the testbench imports them.
mapfile -t packages < <(grep '_pkg\.sv$' rtl/kl_rtl.f)
log "building the top-level testbench on the netlist with Verilator"
smoke_status=FAIL
mkdir -p "$build/obj"
if verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique +define+KL_GATE_LEVEL \
  --timescale 1ps/1ps -Irtl "${packages[@]}" "$netlist" "${verilator_cells[@]}" "${rams[@]}" \
  -f dv/tb.f --top-module kl_tb -Mdir "$build/obj" -j "$jobs" > "$build/smoke_build.log" 2>&1; then
  smoke_built=$(date +%s)
  log "testbench built in $((smoke_built - synth_done)) s"

  # Run smoke from a random initial state
  log "running smoke"
  timeout "$smoke_timeout" "$build/obj/Vkl_tb" +test=smoke +seed=1 +verilator+rand+reset+2 \
    +streams_dir="$build" > "$build/smoke.log" 2>&1
  code=$?
  log "smoke ran for $(($(date +%s) - smoke_built)) s"
  grep "^smoke:\|^summary:\|^TEST" "$build/smoke.log"
  if [[ $code -eq 0 ]] && grep -q "^TEST PASSED" "$build/smoke.log" \
    && ! grep -q "TEST FAILED" "$build/smoke.log"; then
    smoke_status=PASS
  elif [[ $code -eq 124 ]]; then
    log "smoke reached the limit of $smoke_timeout s"
  else
    log "smoke failed with exit code $code, see $build/smoke.log"
  fi
else
  tail -30 "$build/smoke_build.log"
  log "testbench build failed, see $build/smoke_build.log"
fi
smoke_done=$(date +%s)

# Build the reset harness on the netlist with Icarus
log "building the reset harness with Icarus"
xcheck_status=FAIL
if iverilog -g2012 -s kl_gls_xtb -o "$build/kl_gls_xtb.vvp" dv/gls/kl_gls_xtb.sv "$netlist" \
  "${icarus_cells[@]}" "${rams[@]}" > "$build/xcheck_build.log" 2>&1; then

  # Run it from X
  log "running the reset checks from X"
  timeout "$xcheck_timeout" vvp -n "$build/kl_gls_xtb.vvp" > "$build/xcheck.log" 2>&1
  grep "^gls_xtb: " "$build/xcheck.log"
  summary=$(grep "^gls_xtb: [0-9]* passed, [0-9]* failed" "$build/xcheck.log")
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
log "smoke $smoke_status in $((smoke_done - synth_done)) s"
log "reset from X $xcheck_status in $((end - smoke_done)) s"
log "total $((end - start)) s"
[[ $smoke_status == PASS && $xcheck_status == PASS ]]
