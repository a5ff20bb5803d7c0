#!/usr/bin/env bash
# Capture count faults in the clock-controller model
set -uo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="build/bfm_faults"
cd "${root}"
mkdir -p "${build}"

passed=0
failed=0

result() {
  if [ "$1" = ok ]; then
    passed=$((passed + 1))
    echo "run.sh: ok      $2"
  else
    failed=$((failed + 1))
    echo "run.sh: FAILED  $2"
  fi
}

give_up() {
  echo "run.sh: $1"
  echo "${passed} passed, $((failed + 1)) failed"
  exit 1
}

# Plant the fault in a copy of the model. This is a deliberate test bug: with
# +cc_swap_capture the copy answers a pulse-pair request with one capture pulse
# and a single-capture request with a well-formed pair of two, so its own window
# checks stay quiet and only the response check can see the wrong count.
echo "run.sh: copying kl_cc_bfm with the deliberate capture count fault"
awk '
  { print }
  /^  \/\/ Settings$/ {
    print "  bit swap_capture = 1'"'"'b0;"
    print "  initial begin"
    print "    swap_capture = $test$plusargs(\"cc_swap_capture\");"
    print "    if (swap_capture) $display(\"kl_cc_bfm: deliberate test bug, capture count swapped\");"
    print "  end"
  }
' dv/bfm/kl_cc_bfm.sv |
  sed -e 's/pair_q <= cc_loc_i;/pair_q <= cc_loc_i ^ swap_capture;/' \
    -e 's/rise_latency + (cc_loc_i ? 1 : 0) == 1/rise_latency + ((cc_loc_i ^ swap_capture) ? 1 : 0) == 1/' \
    > "${build}/kl_cc_bfm.sv"

# Require all three edits, so a changed model cannot leave the fault out
edits=$(grep -c "swap_capture" "${build}/kl_cc_bfm.sv")
if [ "${edits}" -ne 5 ]; then
  give_up "the fault did not apply to dv/bfm/kl_cc_bfm.sv (${edits} of 5 lines)"
fi
sed "s#^dv/bfm/kl_cc_bfm.sv\$#${build}/kl_cc_bfm.sv#" dv/tb.f > "${build}/tb.f"
grep -q "^${build}/kl_cc_bfm.sv\$" "${build}/tb.f" || give_up "dv/tb.f does not list dv/bfm/kl_cc_bfm.sv"

# Build the testbench on the copy with the options of the regression
echo "run.sh: building the testbench with the faulty model in ${build}"
start=${SECONDS}
python3 scripts/verilator_build.py --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
  -Irtl -f rtl/kl_rtl.f -f dv/models.f -f "${build}/tb.f" \
  --top-module kl_tb -Mdir "${build}/obj" -j "${KL_JOBS:-2}" \
  > "${build}/build.log" 2>&1 || {
  tail -40 "${build}/build.log"
  give_up "Verilator build failed"
}
echo "run.sh: built in $((SECONDS - start)) s"

# Run one test on the faulty build, its log kept in the build folder
run_test() {
  local test=$1
  shift
  local log="${build}/${test}$*.log"
  log="${log// /}"
  "${build}/obj/Vkl_tb" "+test=${test}" "$@" > "${log}" 2>&1
  echo "$? ${log}"
}

# Run the fault-free control and both faults
echo "run.sh: running loc_sample without the fault"
read -r code log < <(run_test loc_sample)
if [ "${code}" -eq 0 ] && grep -q "TEST PASSED" "${log}" &&
  grep -q "kl_response_check: 256 of 256 responses" "${log}"; then
  result ok "loc_sample passes on the copy with the fault off"
else
  result fail "loc_sample fails on the copy with the fault off, log ${log}"
fi

for test in loc_sample stuck_at_full; do
  echo "run.sh: running ${test} with +cc_swap_capture"
  read -r code log < <(run_test "${test}" +cc_swap_capture)
  if ! grep -q "deliberate test bug, capture count swapped" "${log}"; then
    result fail "${test}: the fault was not switched on, log ${log}"
  elif [ "${code}" -ne 0 ] && grep -q "TEST FAILED: response: pattern" "${log}"; then
    result ok "${test} fails on the response check: $(grep -m1 "kl_response_check: ERROR" "${log}")"
  else
    result fail "${test} was not failed by the response check, log ${log}"
  fi
done

echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
