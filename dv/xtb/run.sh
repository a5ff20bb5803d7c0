#!/usr/bin/env bash
# Four-state X checks of the whole block in Icarus
set -uo pipefail

cd "$(dirname "$0")/../.."
build=build/xtb
mkdir -p "$build"

# Build
echo "run.sh: building the harness with Icarus"
if ! bash dv/xtb/build.sh "$build/kl_xtb.vvp"; then
  echo "run.sh: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run and count the checks
echo "run.sh: running the reset and masking checks"
vvp -n -l "$build/xmask.log" "$build/kl_xtb.vvp" +test=xmask > /dev/null 2>&1
grep "^xtb: " "$build/xmask.log" | grep -v "passed, .* failed"
passed=$(grep -c "^xtb: PASS" "$build/xmask.log")
failed=$(grep -c "^xtb: FAIL" "$build/xmask.log")

# A run that ends without its summary counts as a failure
if ! grep -q "^xtb: [0-9]* passed, [0-9]* failed" "$build/xmask.log"; then
  echo "run.sh: simulation ended early"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
