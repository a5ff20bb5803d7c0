#!/usr/bin/env bash
# Build the streaming-scan network testbench and run its tests

set -u
cd "$(dirname "$0")/../.."

BUILD=build/ssn_tb
OBJ=$BUILD/obj
LIST=dv/tests/cases/ssn_regression.list
JOBS=${KL_SSN_JOBS:-3}

# Build unless told not to
if [ "${KL_SSN_NO_BUILD:-0}" != "1" ]; then
  echo "ssn run: building the network testbench with $JOBS jobs"
  mkdir -p "$OBJ"
  start=$(date +%s)
  # Unroll the 400-chain loops so that the compactor taps fold to constants
  if ! verilator --binary --timing --assert -Wno-fatal \
      -O2 --x-assign unique --x-initial unique \
      --unroll-count 400 --unroll-stmts 60000 \
      -Irtl -f rtl/kl_rtl.f -f rtl/kl_ssn_rtl.f -f dv/models.f -f dv/ssn/tb.f \
      dv/ssn/tb/kl_ssn_tb.vlt \
      --top-module kl_ssn_tb -Mdir "$OBJ" -j "$JOBS" > "$BUILD/build.log" 2>&1; then
    tail -40 "$BUILD/build.log"
    echo "ssn run: build failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
  echo "ssn run: built in $(( $(date +%s) - start )) s"
fi

# Run the listed tests, or the ones named on the command line
mkdir -p "$BUILD/logs"
if [ $# -gt 0 ]; then
  entries=$(printf '%s\n' "$@")
else
  entries=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$LIST")
fi
passed=0
failed=0
while read -r name args; do
  [ -z "$name" ] && continue
  log="$BUILD/logs/$name.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$OBJ/Vkl_ssn_tb" "+test=$name" $args > "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "ssn run: PASS $name ($seconds s)"
    passed=$((passed + 1))
  else
    echo "ssn run: FAIL $name ($seconds s), log $log"
    grep -m 1 "TEST FAILED" "$log"
    failed=$((failed + 1))
  fi
  grep "^MEASURE" "$log" | sed 's/^/    /'
done <<< "$entries"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
