#!/usr/bin/env bash
# Slot protocol model checks in Rumur
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

out=build/model
limit=300
models=(kl_ssn_messages kl_ssn_head_tail)
status=0

# Check for the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$out"

for model in "${models[@]}"; do
  src="formal/model/$model.m"
  log="$out/$model.log"
  echo "model: $model"

  # Generate and compile the checker
  if ! rumur --quiet --pack-state off --deadlock-detection stuck \
      --output "$out/$model.c" "$src"; then
    echo "model: $model FAILED, rumur could not read the model"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread; then
    echo "model: $model FAILED, the checker did not compile"
    status=1
    continue
  fi

  # Run it under the time limit
  start=$(date +%s)
  timeout "$limit" "$out/$model" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | sed 's/^[[:space:]]*//')

  if [ "$rc" -eq 124 ]; then
    echo "model: $model FAILED, no result within $limit s (log in $log)"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "model: $model FAILED in $seconds s, ${states:-no state count} (trace in $log)"
    grep -m1 -A2 'error trace for' "$log" | tail -1
    status=1
  else
    echo "model: $model passed in $seconds s, $states"
  fi
done

exit $status
