#!/usr/bin/env bash
# Synthesis and floorplan timing on ASAP7
#
# Usage: syn/run_synth.sh [top [rtl files...]]
# With no arguments the LBIST block (kl_top) is run from rtl/kl_rtl.f, and
# with kl_mbist_top or kl_ssn_top alone the memory BIST block from
# rtl/kl_mbist_rtl.f or the network from rtl/kl_ssn_rtl.f. A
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
echo "run_synth.sh: cells per unit, hierarchical"
whole_block=0
breakdown=()
target=()
if [ $# -eq 0 ]; then
  case "${top}" in
    kl_top | kl_mbist_top)
      whole_block=1
      breakdown=(--breakdown)
      ;;
    kl_ssn_top)
      whole_block=1
      ;;
  esac
fi
# Only the LBIST block has a cell target
if [ "${top}" = "kl_top" ]; then
  target=(--target 12000)
fi
# Go on to the flat run after a failed check, and fail at the end
status=0
python3 "${root}/syn/report.py" --top "${top}" "${breakdown[@]}" \
  --netlist "${results}/1_2_yosys.v" \
  --timing "${reports}/kl_floorplan_timing.rpt" || status=1
echo "run_synth.sh: logs in ${logs#"${root}"/}"

# Synthesize the whole block flat for the instance total, because a
# hierarchical run keeps port buffers and unused configuration fields. The
# gate-level runs take their netlists from here as well.
if [ "${whole_block}" -eq 1 ]; then
  flat="${root}/build/syn/${top}_flat"
  rm -rf "${flat}"
  mkdir -p "${flat}"
  cd "${flat}"
  echo "run_synth.sh: flat synthesis of ${top} in build/syn/${top}_flat"
  if ! make "${make_args[@]}" SYNTH_HIERARCHICAL=0 synth > "${flat}/synth.log" 2>&1 \
    || ! make "${make_args[@]}" SYNTH_HIERARCHICAL=0 2_1_floorplan > "${flat}/floorplan.log" 2>&1; then
    tail -30 "${flat}/synth.log"
    echo "run_synth.sh: flat run failed"
    exit 1
  fi
  flat_results="${flat}/results/asap7/${top}/base"
  flat_reports="${flat}/reports/asap7/${top}/base"
  for file in "${flat_results}/1_2_yosys.v" "${flat_reports}/kl_floorplan_timing.rpt"; do
    if [ ! -s "${file}" ]; then
      echo "run_synth.sh: missing ${file#"${root}"/}"
      exit 1
    fi
  done
  echo "run_synth.sh: whole block, flat"
  python3 "${root}/syn/report.py" --top "${top}" "${target[@]}" \
    --netlist "${flat_results}/1_2_yosys.v" \
    --timing "${flat_reports}/kl_floorplan_timing.rpt" || status=1
  end=$(date +%s)
fi
echo "run_synth.sh: total $((end - start)) s"
if [ "${status}" -ne 0 ]; then
  echo "run_synth.sh: FAILED, a cell count or floorplan slack check did not pass"
  exit 1
fi
