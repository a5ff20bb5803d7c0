#!/usr/bin/env bash
# Sample circuit fault grading
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/../.."
build=build/grade
grade=dv/grade
seed0=${KL_GRADE_SEED0:-ace1246895bd1357}
started=$(date +%s)
mkdir -p "$build/export"

say() { echo "run_grade: $*"; }
fail() {
  say "FAILED: $*"
  say "runtime $(($(date +%s) - started)) s"
  exit 1
}

# Run one step in the background with its own log
step() {
  local name=$1
  shift
  ("$@" > "$build/$name.log" 2>&1 || { echo "exit $?" >> "$build/$name.log"; exit 1; }) &
  eval "pid_$name=$!"
}

# Wait for a step and show its log
finish() {
  local name=$1 pid_var="pid_$1"
  if ! wait "${!pid_var}"; then
    tail -n 40 "$build/$name.log"
    fail "step $name"
  fi
  grep -v "Cuda unavailable" "$build/$name.log" | grep "^kl_grade" || true
  say "step $name done"
}

# Check the tools
for tool in yosys yosys-abc verilator sby; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done

# Pick an interpreter for kyupy 0.0.6, which needs Python 3.12 or later.
# python3.13 and python3.12 on PATH come first, then python3 and the system one.
python=""
for candidate in python3.13 python3.12 python3 /usr/bin/python3; do
  if command -v "$candidate" > /dev/null &&
    "$candidate" -c 'import sys; sys.exit(sys.version_info < (3, 12))' 2> /dev/null; then
    python=$(command -v "$candidate")
    break
  fi
done
[[ -n "$python" ]] || fail "no Python 3.12 or later found"

# Create the virtual environment when it is missing
venv_python=$build/venv/bin/python
if ! "$venv_python" -c 'import kyupy, numpy' 2> /dev/null; then
  say "creating $build/venv with $python ($("$python" --version))"
  rm -rf "$build/venv"
  "$python" -m venv "$build/venv" || fail "venv"
  "$build/venv/bin/pip" install -q kyupy==0.0.6 numpy || fail "pip install"
fi
grade_py() { "$venv_python" "$grade/kl_grade.py" --netlist "$build/kl_sample_logic_gates.v" \
  --masked-chains "${KL_GRADE_MASKED_CHAINS:-}" "$@"; }

# Synthesize the logic and export the model's patterns
say "synthesizing the sample logic and exporting patterns"
step synth yosys -q -l "$build/synth_yosys.log" "$grade/kl_grade_synth.ys"
step export_build verilator --binary -Wno-fatal -Wno-DECLFILENAME --top-module kl_grade_export \
  -Mdir "$build/export/obj" rtl/kl_pkg.sv rtl/kl_tables_pkg.sv dv/model/kl_model_pkg.sv \
  "$grade/kl_grade_export.sv"
finish synth
finish export_build
export_bin=$build/export/obj/Vkl_grade_export
step export "$export_bin" +out="$build/export" +seed0="$seed0"
finish export

# Fault-simulate the random patterns
say "fault-simulating 16,384 random patterns"
step stuck grade_py simulate --kind stuck --patterns "$build/export/random.txt" \
  --out "$build/stuck_random.json"
step transition grade_py simulate --kind transition --patterns "$build/export/random.txt" \
  --out "$build/transition_random.json"
finish stuck

# Derive cubes and solve the top-off seeds
say "deriving test cubes and top-off seeds"
rm -rf "$build/miter"
step topoff grade_py topoff --remaining "$build/stuck_random.json" \
  --unit "$build/export/unit.txt" --out-dir "$build"
finish topoff

# Prove the undetectable faults and export the top-off run
if [[ -f "$build/miter/kl_grade_miter.sby" ]]; then
  say "proving the undetectable faults with a miter"
  step miter sby -f -d "$build/miter/proof" "$build/miter/kl_grade_miter.sby"
fi
if [[ -s "$build/topoff_seeds.txt" ]]; then
  step export_topoff "$export_bin" +out="$build/export" +seed0="$seed0" \
    +topoff="$build/topoff_seeds.txt"
  finish export_topoff
fi
finish transition
if [[ -f "$build/miter/kl_grade_miter.sby" ]]; then
  wait "$pid_miter" || true
  grep -h "summary\|DONE" "$build/miter.log" || true
fi

# Grade the top-off patterns and report
say "grading the top-off patterns"
status=0
if ! grade_py final --stuck "$build/stuck_random.json" \
  --transition "$build/transition_random.json" --unit "$build/export/unit.txt" \
  --topoff "$build/topoff.json" --topoff-patterns "$build/export/topoff.txt" \
  --miter-status "$build/miter/proof/status" 2>&1 |
  grep -v "Cuda unavailable" | tee "$build/report.txt"; then
  status=1
fi

# Apply the top-off seeds through the block from the seed table
if [[ -s "$build/topoff_seeds.txt" ]]; then
  say "applying the top-off seeds through the block"
  if ! python3 scripts/run_tests.py --build-only > "$build/topoff_block_build.log" 2>&1; then
    say "FAILED: top-level testbench build, see $build/topoff_block_build.log"
    status=1
  elif ! build/tb/obj/Vkl_tb +test=topoff +seeds="$build/topoff_seeds.txt" +seed0="$seed0" \
    > "$build/topoff_block.log" 2>&1 || ! grep -q "TEST PASSED" "$build/topoff_block.log"; then
    tail -n 20 "$build/topoff_block.log"
    say "FAILED: top-off seeds through the block"
    status=1
  else
    grep "MEASURE" "$build/topoff_block.log" || true
    say "top-off seeds through the block: loads and signatures match the model"
  fi
else
  say "no top-off seeds were needed, so none are applied through the block"
fi

# Compare the block's verdicts with kyupy's on 200 patched faults
bash "$grade/run_verdicts.sh" || status=1
say "runtime $(($(date +%s) - started)) s"
[[ $status -eq 0 ]] || fail "grading"
say "passed"
