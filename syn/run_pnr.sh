#!/usr/bin/env bash
# Layout of the whole block with the stock flow
#
# Usage: syn/run_pnr.sh [top [build folder]]
# Runs synthesis (flat), floorplan, placement, clock tree, routing and the
# final reports of the stock OpenROAD flow on ASAP7, then prints the sign-off
# figures with syn/pnr_report.py. The top is kl_top (the LBIST block),
# kl_mbist_top (the memory BIST block) or kl_ssn_top (the streaming-scan
# network), and the build folder defaults to build/pnr/<top>.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
top="${1:-kl_top}"
build="${2:-${root}/build/pnr/${top}}"

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

# Yosys's abc can hang with a long TMPDIR.
export TMPDIR=/tmp
export NUM_CORES="${NUM_CORES:-$(nproc)}"

make_args=(-f "${FLOW_HOME}/Makefile" "DESIGN_CONFIG=${root}/syn/config.mk"
  "KL_TOP=${top}" SYNTH_HIERARCHICAL=0)

# Start from an empty folder, because make does not see changes to config.mk
rm -rf "${build}"
mkdir -p "${build}"
cd "${build}"
start=$(date +%s)

# Run each stage and time it
for stage in synth floorplan place cts route finish; do
  stage_start=$(date +%s)
  echo "run_pnr.sh: ${stage}"
  if ! make "${make_args[@]}" "${stage}" > "${build}/${stage}.log" 2>&1; then
    tail -40 "${build}/${stage}.log"
    echo "run_pnr.sh: ${stage} failed, see ${stage}.log in the build folder"
    exit 1
  fi
  echo "run_pnr.sh: ${stage} took $(($(date +%s) - stage_start)) s"
done

# Time the routed design at both corners
results="${build}/results/asap7/${top}/base"
reports="${build}/reports/asap7/${top}/base"
logs="${build}/logs/asap7/${top}/base"
echo "run_pnr.sh: sign-off timing of the routed design"
if ! KL_PNR_REPORT="${reports}/kl_pnr_timing.rpt" make "${make_args[@]}" \
  run RUN_SCRIPT="${root}/syn/pnr_timing.tcl" > "${build}/signoff.log" 2>&1; then
  tail -40 "${build}/signoff.log"
  echo "run_pnr.sh: sign-off timing failed, see signoff.log in the build folder"
  exit 1
fi

# Report
# The timing report names the clocks whose ports the block has.
python3 "${root}/syn/pnr_report.py" --reports "${reports}" --logs "${logs}" \
  --results "${results}" --top "${top}"
echo "run_pnr.sh: total $(($(date +%s) - start)) s"
