#!/usr/bin/env bash
# Synthesis and floorplan timing on ASAP7
#
# Usage: syn/run_synth.sh [top [rtl files...]]
# With no arguments the whole block (kl_top) is run from rtl/kl_rtl.f. A
# subset is given as its top module and its files relative to the repository.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
top="${1:-kl_top}"
shift || true
build="${root}/build/syn/${top}"

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

# Yosys's abc can hang with a long TMPDIR.
export TMPDIR=/tmp
export KL_PRE_PLACEMENT=1

make_args=(-f "${FLOW_HOME}/Makefile" "DESIGN_CONFIG=${root}/syn/config.mk" "KL_TOP=${top}")
if [ $# -gt 0 ]; then
  make_args+=("KL_RTL_FILES=$*")
fi

results="${build}/results/asap7/${top}/base"
reports="${build}/reports/asap7/${top}/base"
logs="${build}/logs/asap7/${top}/base"

# Start from an empty folder, because make does not see changes to config.mk
rm -rf "${build}"
mkdir -p "${build}"
cd "${build}"
start=$(date +%s)

# Synthesize
echo "run_synth.sh: synthesis of ${top} in build/syn/${top}"
if ! make "${make_args[@]}" synth > "${build}/synth.log" 2>&1; then
  tail -30 "${build}/synth.log"
  echo "run_synth.sh: synthesis failed, see build/syn/${top}/synth.log"
  exit 1
fi
synth_done=$(date +%s)
echo "run_synth.sh: synthesis took $((synth_done - start)) s"

# Check timing at the floorplan
echo "run_synth.sh: floorplan timing"
if ! make "${make_args[@]}" 2_1_floorplan > "${build}/floorplan.log" 2>&1; then
  tail -30 "${build}/floorplan.log"
  echo "run_synth.sh: floorplan failed, see build/syn/${top}/floorplan.log"
  exit 1
fi
end=$(date +%s)
echo "run_synth.sh: floorplan took $((end - synth_done)) s"

# Report
for file in "${results}/1_2_yosys.v" "${reports}/kl_floorplan_timing.rpt"; do
  if [ ! -s "${file}" ]; then
    echo "run_synth.sh: missing ${file#"${root}"/}"
    exit 1
  fi
done
python3 "${root}/syn/report.py" --top "${top}" \
  --netlist "${results}/1_2_yosys.v" \
  --timing "${reports}/kl_floorplan_timing.rpt"
echo "run_synth.sh: logs in ${logs#"${root}"/}"
echo "run_synth.sh: total $((end - start)) s"
