#!/usr/bin/env bash
# Block verdicts on the patched sample logic against kyupy
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/../.."
build=build/grade
out=$build/verdicts
venv_python=$build/venv/bin/python
started=$(date +%s)

say() { echo "run_verdicts: $*"; }
fail() {
  say "FAILED: $*"
  say "runtime $(($(date +%s) - started)) s"
  exit 1
}

for tool in iverilog vvp yosys; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -x $venv_python ]] || fail "$venv_python missing, run the grading first"

# Patch 200 faults into copies of the gate netlist
say "patching 200 stuck-at faults into the gate netlist"
"$venv_python" dv/grade/kl_grade.py --netlist "$build/kl_sample_logic_gates.v" \
  --masked-chains "${KL_GRADE_MASKED_CHAINS:-}" patch \
  --patterns "$build/export/random.txt" --pattern-count 8 --out-dir "$build/patched" \
  > "$build/patch.log" 2>&1 || fail "patch, see $build/patch.log"
grep "^kl_grade" "$build/patch.log" || true

# Run arguments shared by every run
patterns=$("$venv_python" -c 'import json, sys; print(json.load(open(sys.argv[1]))["patterns"])' \
  "$build/patched/verdicts.json")
masked=$("$venv_python" -c 'import sys; print(format(sum(1 << int(c) for c in sys.argv[1].split(",") if c), "x"))' \
  "${KL_GRADE_MASKED_CHAINS:-}")
export KL_VERDICT_ARGS="+test=sample +patterns=$patterns +interval=1 +seed0=${KL_GRADE_SEED0:-ace1246895bd1357} +masked=$masked"
rm -rf "$out"
mkdir -p "$out"

# Dump the fault-free signatures once
say "fault-free dump run, $patterns patterns"
bash dv/xtb/build.sh "$out/good.vvp" > "$out/good_build.log" 2>&1 || fail "harness build"
# shellcheck disable=SC2086
vvp -n "$out/good.vvp" $KL_VERDICT_ARGS +sig_out="$out/golden.hex" > "$out/good.log" 2>&1
grep -q "^xtb: PASS sample_dump" "$out/good.log" || fail "fault-free dump, see $out/good.log"

# Build and run one patched copy in compare mode
one_fault() {
  local netlist=$1 name
  name=$(basename "$netlist" .v)
  if bash dv/xtb/build.sh "$out/$name.vvp" "$netlist" > "$out/$name.log" 2>&1; then
    # shellcheck disable=SC2086
    vvp -n "$out/$name.vvp" $KL_VERDICT_ARGS +golden="$out/golden.hex" >> "$out/$name.log" 2>&1 || true
  fi
  rm -f "$out/$name.vvp"
  grep -o "verdict [A-Z]*" "$out/$name.log" | tail -n 1 | sed "s/^verdict /$name /" > "$out/$name.txt" || true
}
export -f one_fault
export out

# Run the copies in parallel
workers=${NUM_CORES:-$(nproc)}
say "running $(ls "$build"/patched/fault_*.v | wc -l) patched copies on $workers workers"
ls "$build"/patched/fault_*.v | xargs -P "$workers" -I {} bash -c 'one_fault "$1"' _ {}

# Compare with kyupy
status=0
"$venv_python" dv/grade/kl_verdicts.py --verdicts "$build/patched/verdicts.json" --results "$out" ||
  status=1
say "runtime $(($(date +%s) - started)) s"
[[ $status -eq 0 ]] || fail "verdicts"
say "passed"
