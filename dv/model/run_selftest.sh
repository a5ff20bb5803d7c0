#!/usr/bin/env bash
# Konya-LBIST model self-test
set -euo pipefail
cd "$(dirname "$0")/../.."

build=build/model
mkdir -p "$build"

# Keep loops rolled, because unrolled known-answer loops take minutes of constant folding
echo "run_selftest: building with Verilator"
verilator --binary --timing -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM --unroll-count 1 \
  --top-module kl_model_selftest -Mdir "$build/obj" \
  rtl/kl_pkg.sv rtl/kl_tables_pkg.sv \
  dv/model/kl_model_pkg.sv dv/tb/kl_scoreboard.sv dv/model/kl_model_selftest.sv \
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

echo "run_selftest: running the model self-test"
"$build/obj/Vkl_model_selftest" +out="$build" | tee "$build/selftest.log"

echo "run_selftest: checking the streams with galois"
python3 scripts/check_signatures.py "$build/streams.txt" --observed "$build/observed.txt"

# Flip the last digit of the first observed signature
echo "run_selftest: checking that a wrong observed signature fails"
awk 'NR == 1 { last = substr($2, 16, 1); $2 = substr($2, 1, 15) (last == "0" ? "1" : "0") } { print }' \
  "$build/observed.txt" > "$build/observed_bad.txt"
if python3 scripts/check_signatures.py "$build/streams.txt" \
    --observed "$build/observed_bad.txt" > "$build/negative_observed.log" 2>&1; then
  echo "run_selftest: FAILED, wrong observed signature accepted"
  exit 1
fi

echo "run_selftest: checking that an unparsed line fails"
{ cat "$build/streams.txt"; echo "symbols 12"; } > "$build/streams_bad.txt"
if python3 scripts/check_signatures.py "$build/streams_bad.txt" \
    > "$build/negative_streams.log" 2>&1; then
  echo "run_selftest: FAILED, unparsed line accepted"
  exit 1
fi
echo "run_selftest: all checks passed"
