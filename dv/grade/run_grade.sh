#!/usr/bin/env bash
# Sample circuit fault grading
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/../.."
build=build/grade
grade=dv/grade
seed0=${KL_GRADE_SEED0:-ace1246895bd1357}
workers=${NUM_CORES:-$(nproc)}
started=$(date +%s)
status=0
trap 'kill $(jobs -p) 2> /dev/null || true' EXIT
times=()
mkdir -p "$build/export"

say() { echo "run_grade: $*"; }
show_times() {
  say "step times:"
  for entry in "${times[@]}"; do
    say "  $entry"
  done
  say "total $(($(date +%s) - started)) s"
}
fail() {
  say "FAILED: $*"
  show_times
  exit 1
}

# Start one step in the background with its own log and end time
step() {
  local name=$1
  shift
  rm -f "$build/$name.end"
  (
    result=0
    "$@" > "$build/$name.log" 2>&1 || result=$?
    date +%s > "$build/$name.end"
    [[ $result -eq 0 ]] || { echo "exit $result" >> "$build/$name.log"; exit 1; }
  ) &
  eval "pid_$name=$!"
  eval "start_$name=$(date +%s)"
}

# Wait for a step, show its log lines and its wall time
wait_step() {
  local name=$1 pid_var="pid_$1" start_var="start_$1" result=0
  wait "${!pid_var}" || result=1
  local seconds=$(($(cat "$build/$name.end" 2> /dev/null || date +%s) - ${!start_var}))
  times+=("$(printf '%-20s %5d s' "$name" "$seconds")")
  grep -v "Cuda unavailable\|Numba unavailable" "$build/$name.log" |
    grep "^kl_grade\|^run_verdicts\|^kl_verdicts" || true
  if [[ $result -ne 0 ]]; then
    tail -n 40 "$build/$name.log"
    say "step $name FAILED after $seconds s"
    return 1
  fi
  say "step $name done in $seconds s"
}

# Stop the run when a step that later steps need fails
finish() {
  wait_step "$1" || fail "step $1"
}

# Check the tools
for tool in yosys yosys-abc verilator sby iverilog vvp; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done

# Pick an interpreter for kyupy 0.0.6, which needs Python 3.12 or later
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
  step venv bash -c "'$python' -m venv '$build/venv' && '$build/venv/bin/pip' install -q kyupy==0.0.6 numpy"
  finish venv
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
step topoff grade_py topoff --remaining "$build/stuck_random.json" \
  --unit "$build/export/unit.txt" --out-dir "$build"
finish topoff
[[ -s "$build/topoff_seeds.txt" ]] || fail "no top-off seeds were written"

# Export the top-off run from the model
step export_topoff "$export_bin" +out="$build/export" +seed0="$seed0" \
  +topoff="$build/topoff_seeds.txt"
finish export_topoff
finish transition

# Grade the top-off patterns and classify every missed fault
say "grading the top-off patterns and classifying the missed faults"
rm -rf "$build/miter"
step classify grade_py classify --stuck "$build/stuck_random.json" \
  --transition "$build/transition_random.json" --unit "$build/export/unit.txt" \
  --topoff "$build/topoff.json" --topoff-patterns "$build/export/topoff.txt" \
  --out-dir "$build" --out "$build/classes.json"
finish classify

# Run every miter, the faults called undetectable and the checks of each kind
run_miter() {
  timeout 1200 sby -f -d "$1/proof" "$1/kl_grade_miter.sby" > "$1/sby.log" 2>&1 || true
  echo "$(basename "$1") $(head -n 1 "$1/proof/status" 2> /dev/null || echo MISSING)"
}
run_miters() {
  find "$build/miter" -mindepth 1 -maxdepth 1 -type d | sort |
    xargs -P "$workers" -I {} bash -c 'run_miter "$1"' _ {}
}
export -f run_miter
say "running $(find "$build/miter" -mindepth 1 -maxdepth 1 -type d | wc -l) miter proofs on $workers workers"
step miter run_miters
wait_step miter || status=1
sed 's/^/run_grade: miter /' "$build/miter.log"

# Report the figures and the class of every missed fault
step report grade_py report --classes "$build/classes.json" --out-dir "$build"
wait_step report || status=1
grep -v "Cuda unavailable\|Numba unavailable" "$build/report.log" | grep -v "^kl_grade" |
  tee "$build/report.txt"

# Apply the top-off seeds through the block from the seed table
say "building the top-level testbench for the top-off run"
step tb_build python3 scripts/run_tests.py --build-only
if ! wait_step tb_build; then
  status=1
else
  say "applying $(wc -l < "$build/topoff_seeds.txt") top-off seeds through the block"
  step topoff_block build/tb/obj/Vkl_tb +test=topoff +seeds="$build/topoff_seeds.txt" \
    +seed0="$seed0"
  if ! wait_step topoff_block || ! grep -q "TEST PASSED" "$build/topoff_block.log"; then
    tail -n 20 "$build/topoff_block.log"
    say "FAILED: top-off seeds through the block"
    status=1
  else
    grep "MEASURE" "$build/topoff_block.log" || true
    say "top-off seeds through the block: loads and signatures match the model"
  fi
fi

# Compare the block's verdicts with kyupy's on 200 patched faults
step verdicts bash "$grade/run_verdicts.sh"
wait_step verdicts || status=1

show_times
[[ $status -eq 0 ]] || fail "grading"
say "passed"
