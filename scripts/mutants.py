#!/usr/bin/env python3
"""Mutation testing: draw one-line RTL faults once, then run each on a copy."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

import job_slots

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
CI_UNITS = os.path.join(ROOT, "dv", "tests", "cases", "mutant_units.list")
WAIVERS = os.path.join(ROOT, "dv", "tests", "cases", "mutant_waivers.list")
MAX_WAIVED = 2
WORK = os.path.join(ROOT, "build", "mutants")
# Survivors with an equivalence proof in place of a test
EQUIVALENCES = os.path.join(ROOT, "dv", "tests", "cases", "mutant_equivalences.list")
PROOFS = os.path.join(ROOT, "formal", "mutant_eq")
PROOF_WORK = os.path.join(ROOT, "build", "mutant_eq")
PROOF_TIMEOUT = 1800
# Each block draws its own rows across its own units
BLOCKS = {
    "lbist": {
        "units": ["kl_regs", "kl_part", "kl_seq", "kl_prpg", "kl_xmask", "kl_sig", "kl_diag"],
        "top": "kl_top",
        "files": ["-f", "rtl/kl_rtl.f", "-f", "dv/models.f"],
        "total": 30,
    },
    "mbist": {
        "units": ["kl_mbist_regs", "kl_mbist_ctrl", "kl_mbist_march", "kl_mbist_bira",
                  "kl_mbist_collar"],
        "top": "kl_mbist_top",
        "files": ["-f", "rtl/kl_mbist_rtl.f", "-f", "dv/mbist/lint_models.f"],
        "total": 30,
    },
    "ssn": {
        "units": ["kl_ssn_host", "kl_ssn_node", "kl_ssn_tdr"],
        "top": "kl_ssn_top",
        "files": ["-f", "rtl/kl_ssn_rtl.f"],
        "total": 20,
    },
}
UNITS = [unit for block in BLOCKS.values() for unit in block["units"]]
# Prefixes of the top-level tests of each testbench, as run_tests.py names them
BENCH_PREFIXES = (("mbist_", "mtop"), ("ssn_", "ssn"))
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Fixed operator list: name, pattern, replacement (first match on the line)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("plus_to_minus", r"\+ 1\b", "- 1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("xor_to_or", r"(?<!\^)\^(?!\^)", "|"),
    ("and_to_or", r"(?<![&])&(?![&])", "|"),
    ("drop_not", r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"state|count|req|ack|valid|ready|start|abort|busy|done|timeout|pending|"
    r"lock|err|phase|slot|settle|last|first|event|idle|go|hold|wait|fire|"
    r"ptr|level|full|empty|active|run|window|swap", re.I)


def log(msg):
    print(f"mutants: {msg}", flush=True)


def unit_files(units):
    files = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        base = name[:-len(".sv")]
        if name.endswith(".sv") and any(base == u or base.startswith(u + "_") for u in units):
            # A file of a longer unit name belongs to that unit, not to its prefix
            if unit_of(os.path.join("rtl", name)) in units:
                files.append(os.path.join("rtl", name))
    return files


def unit_of(path):
    base = os.path.basename(path)[:-3]
    return max((u for u in UNITS if base == u or base.startswith(u + "_")), key=len)


def block_of(unit):
    return next(name for name, block in BLOCKS.items() if unit in block["units"])


def candidates(units):
    rows = []
    for path in unit_files(units):
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            lines = handle.readlines()
        in_assert = False
        for number, text in enumerate(lines, start=1):
            code = text.split("//", 1)[0]
            if "KL_ASSERT" in code or "KL_COVER" in code:
                in_assert = True
            if in_assert:
                if code.rstrip().endswith(")") or code.rstrip().endswith(");"):
                    in_assert = False
                continue
            stripped = code.strip()
            if not stripped or stripped.startswith(("import", "parameter", "localparam", "`")):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((path, number, kind))
    return rows


def shuf_pick(items, count, tag):
    text = "\n".join(f"{p}:{n}" for p, n, _ in items) + "\n"
    source = os.path.join(WORK, f"random_{tag}")
    os.makedirs(WORK, exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((f"konya-lbist-{tag}\n" * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    picked = set(result.stdout.split())
    return [item for item in items if f"{item[0]}:{item[1]}" in picked]


def default_test(unit):
    return "unit_" + unit[len("kl_"):]


def draw(block):
    existing = read_table()
    if existing:
        log(f"{TABLE} already holds {len(existing)} rows; later draws only add rows")
    have = {(r["file"], int(r["line"])) for r in existing}
    units = BLOCKS[block]["units"]
    need = BLOCKS[block]["total"] - sum(1 for r in existing if r["unit"] in units)
    if need <= 0:
        log(f"{block}: table complete, nothing drawn")
        return 0
    pool = [c for c in candidates(units) if (c[0], c[1]) not in have]
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    if len(control) < (need + 1) // 2 or len(data) < need // 2:
        log(f"{block}: {len(control)} control and {len(data)} data lines in "
            f"{', '.join(units)}, too few for {need} rows, so nothing is drawn")
        return 1
    # The LBIST rows were drawn with the tags alone, so they keep them
    tag = "" if block == "lbist" else f"{block}-"
    picks = (shuf_pick(control, (need + 1) // 2, tag + "control")
             + shuf_pick(data, need // 2, tag + "data"))
    rows = list(existing)
    first_id = max((int(r["id"][1:]) for r in existing), default=0) + 1
    for index, (path, number, kind) in enumerate(sorted(picks), start=first_id):
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            line = handle.readlines()[number - 1].rstrip("\n")
        code = line.split("//", 1)[0]
        applicable = [op for op in OPERATORS if re.search(op[1], code)]
        # Pick the operator from the fixed list by the line number
        name, pattern, replacement = applicable[number % len(applicable)]
        mutated = re.sub(pattern, replacement, code, count=1) + line[len(code):]
        unit = unit_of(path)
        rows.append({
            "id": f"M{index:02d}", "unit": unit, "file": path, "line": str(number),
            "class": kind, "operator": name, "old": line.strip(), "new": mutated.strip(),
            "test": default_test(unit),
        })
    write_table(rows)
    log(f"drew {len(picks)} rows into {os.path.relpath(TABLE, ROOT)}")
    return 0


def read_waivers(rows):
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS, encoding="utf-8") as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    mutant, _, reason = line.partition(" ")
                    waivers[mutant] = reason.strip()
    unit_of_row = {r["id"]: r["unit"] for r in rows}
    for block in BLOCKS:
        count = sum(1 for m in waivers if m in unit_of_row and block_of(unit_of_row[m]) == block)
        if count > MAX_WAIVED:
            sys.exit(f"mutants: {count} waivers in {block}, at most {MAX_WAIVED} are allowed")
    return waivers


def read_equivalences():
    proofs = {}
    if os.path.exists(EQUIVALENCES):
        with open(EQUIVALENCES, encoding="utf-8") as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                fields = line.split(None, 2)
                if len(fields) < 3:
                    sys.exit(f"mutants: {os.path.relpath(EQUIVALENCES, ROOT)} needs a row, a proof "
                             f"and a reason on each line: {line}")
                proofs[fields[0]] = fields[1]
    return proofs


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8") as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", encoding="utf-8", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({k: row[k] for k in FIELDS})


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    number = int(row["line"])
    matches = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i + 1 - number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return True


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in ("rtl", "dv", "scripts"):
        shutil.copytree(os.path.join(ROOT, item), os.path.join(tree, item))


def test_env(count):
    # Coverage is not read from a mutant run, so build without it
    env = job_slots.child_env(count, job_slots.compiler_cache_env())
    env["KL_COVERAGE"] = "0"
    return env


def bench_of(test):
    if not test.startswith("unit_"):
        return next((kind for prefix, kind in BENCH_PREFIXES if test.startswith(prefix)), "top")
    return None


def seed_bench(kind):
    """Build the unmutated testbench once, so that every mutant build reuses its unchanged files."""
    tree = os.path.join(WORK, f"seed_{kind}")
    copy_tree(tree)
    with job_slots.hold(job_slots.jobs(), urgent=True) as count:
        start = time.time()
        cmd = [sys.executable, "scripts/run_tests.py", "--build-only", kind]
        result = subprocess.run(cmd, cwd=tree, capture_output=True, text=True, env=test_env(count))
    with open(os.path.join(WORK, f"seed_{kind}.log"), "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    log(f"unmutated {kind} testbench {'built' if result.returncode == 0 else 'failed to build'} "
        f"in {time.time() - start:.0f} s")
    return result.returncode == 0


def run_row(row, seeds=None):
    # Wait for the unmutated build of the row's testbench before taking a slot
    bench = bench_of(row["test"])
    if seeds and bench in seeds and not seeds[bench].result():
        return row["id"], "not run, the unmutated testbench does not build", 0.0
    with job_slots.hold() as count:
        return run_row_in_slot(row, count)


def run_row_in_slot(row, count):
    tree = os.path.join(WORK, row["id"])
    copy_tree(tree)
    if not apply(row, tree):
        return row["id"], "line gone", 0.0
    start = time.time()

    # Elaborate the whole mutated block as the lint build does
    block = BLOCKS[block_of(row["unit"])]
    slang = subprocess.run(["slang", "-Irtl", "--top", block["top"]] + block["files"],
                           cwd=tree, capture_output=True, text=True)
    if slang.returncode != 0:
        with open(os.path.join(WORK, f"{row['id']}.log"), "w", encoding="utf-8") as handle:
            handle.write(slang.stdout + slang.stderr)
        return row["id"], "does not build", time.time() - start

    cmd = [sys.executable, "scripts/run_tests.py", "--only", row["test"]]
    result = subprocess.run(cmd, cwd=tree, capture_output=True, text=True, env=test_env(count))
    output = result.stdout + result.stderr
    with open(os.path.join(WORK, f"{row['id']}.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    # Read the test's own log too, because a bench that fails to build is no kill
    for label in [row["test"]] + [prefix + row["test"] for prefix, _ in BENCH_PREFIXES]:
        test_log = os.path.join(tree, "build", "logs", f"{label}.log")
        if os.path.exists(test_log):
            with open(test_log, encoding="utf-8", errors="replace") as handle:
                output += handle.read()
    if re.search(r"build failed|Exiting due to \d+ error|error\(s\) during elaboration", output):
        return row["id"], "does not build", time.time() - start
    if "run_tests: no test ran" in output:
        return row["id"], "no test ran", time.time() - start
    if "wall-clock limit" in output:
        return row["id"], "timed out (not a kill)", time.time() - start
    match = re.findall(r"^(\d+) passed, (\d+) failed", output, re.M)
    if not match or int(match[-1][0]) + int(match[-1][1]) == 0:
        return row["id"], "no test ran", time.time() - start
    killed = int(match[-1][1]) > 0
    return row["id"], "killed" if killed else "survived", time.time() - start


def proof_config(proof):
    for kind in ("eqy", "sby"):
        path = os.path.join(PROOFS, f"{proof}.{kind}")
        if os.path.exists(path):
            return path, kind
    return None, None


def run_proof_tool(cmd, cwd):
    # Run in its own session, so that a time-out also ends the solvers below
    env = dict(os.environ, TMPDIR="/tmp")
    process = subprocess.Popen(cmd, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=PROOF_TIMEOUT)
        return output, process.returncode, False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        return output or "", None, True


def prove_row(row, proof):
    work = os.path.join(PROOF_WORK, row["id"])
    log_path = os.path.join(PROOF_WORK, f"{row['id']}.log")
    start = time.time()

    # Lay out the product as rtl/ and the mutated copy as mutant/rtl/
    shutil.rmtree(work, ignore_errors=True)
    mutant = os.path.join(work, "mutant")
    for item in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, item), os.path.join(work, item))
        shutil.copytree(os.path.join(ROOT, item), os.path.join(mutant, item))
    if not apply(row, mutant):
        return row["id"], "line gone", 0.0

    block = BLOCKS[block_of(row["unit"])]
    slang = subprocess.run(["slang", "-Irtl", "--top", block["top"]] + block["files"],
                           cwd=mutant, capture_output=True, text=True)
    if slang.returncode != 0:
        with open(log_path, "w", encoding="utf-8") as handle:
            handle.write(slang.stdout + slang.stderr)
        return row["id"], "does not build", time.time() - start

    # Rename the mutated module, so that a miter can hold both copies
    with open(os.path.join(mutant, row["file"]), encoding="utf-8") as handle:
        text = handle.read()
    text = re.sub(r"^(\s*module\s+)(\w+)", r"\g<1>\g<2>_mutant", text, flags=re.M)
    base = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(mutant, f"{base}_mutant.sv"), "w", encoding="utf-8") as handle:
        handle.write(text)

    config, kind = proof_config(proof)
    if not config:
        return row["id"], f"not proved (no proof {proof})", time.time() - start
    for entry in os.listdir(PROOFS):
        shutil.copy(os.path.join(PROOFS, entry), work)
    name = os.path.basename(config)
    with open(config, encoding="utf-8") as handle:
        tasks = re.search(r"^\[tasks\]\n((?:[ \t]*\w+[ \t]*\n)+)", handle.read(), re.M)
    expected = len(tasks.group(1).split()) if tasks else 1

    # Run the tasks side by side, each in a slot of its own, because the time
    # limit covers the whole proof
    with job_slots.hold(max(2 if kind == "eqy" else 1, expected), urgent=True,
                        together=True) as count:
        cmd = ["eqy" if kind == "eqy" else "sby", "-f", "-j", str(count), name]
        try:
            output, returncode, timed_out = run_proof_tool(cmd, work)
        except OSError as exc:
            output, returncode, timed_out = f"cannot run {cmd[0]}: {exc}\n", None, False
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(output)

    # Pass only when every task reports PASS and the tool exits cleanly
    done = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    if timed_out:
        status = "time-out"
    elif not done:
        status = "error"
    elif any(s != "PASS" for s in done):
        status = next(s for s in done if s != "PASS").lower()
    elif len(done) < expected or returncode != 0:
        status = "error"
    elif kind == "eqy" and "Successfully proved designs equivalent" not in output:
        status = "error"
    else:
        return row["id"], "proved equivalent", time.time() - start
    return row["id"], f"not proved ({status})", time.time() - start


def run(ci_only, block=None, only=None):
    rows = read_table()
    if not rows:
        log("no mutant table, so the mutant run fails")
        return 1
    if block:
        rows = [r for r in rows if block_of(r["unit"]) == block]
    if only:
        rows = [r for r in rows if r["id"] in only]
    if ci_only:
        enabled = set()
        if os.path.exists(CI_UNITS):
            with open(CI_UNITS, encoding="utf-8") as handle:
                enabled = {l.split("#", 1)[0].strip() for l in handle} - {""}
        rows = [r for r in rows if r["unit"] in enabled]
        log(f"units in CI: {', '.join(sorted(enabled)) or 'none'}; {len(rows)} mutants")
        if not rows:
            log("no unit has joined the mutant run yet")
            return 0
    proofs = read_equivalences()

    # Start the proofs first, because each holds its slots for its whole run
    proved_rows = [row for row in rows if row["id"] in proofs]
    tested_rows = [row for row in rows if row["id"] not in proofs]

    # Take the rows of a unit bench in turns across units, so that the first
    # build of each bench is done before the next mutant of that unit reuses it
    seen = {}
    for row in tested_rows:
        seen[row["test"]] = seen.get(row["test"], 0) + 1
        row["turn"] = seen[row["test"]]
    tested_rows.sort(key=lambda row: (bench_of(row["test"]) is not None, row["turn"]))
    benches = sorted({bench_of(row["test"]) for row in tested_rows} - {None})

    workers = job_slots.jobs()
    log(f"{len(rows)} rows on {workers} workers, sharing {job_slots.cores()} CPU slots")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(prove_row, row, proofs[row["id"]]) for row in proved_rows]
        # A top-level test needs its whole testbench rebuilt for each mutant
        seeds = {kind: pool.submit(seed_bench, kind) for kind in benches}
        futures += [pool.submit(run_row, row, seeds) for row in tested_rows]
        for future in concurrent.futures.as_completed(futures):
            mutant, outcome, seconds = future.result()
            log(f"{mutant}: {outcome} ({seconds:.0f} s)")
            results.append((mutant, outcome))
    results.sort(key=lambda result: int(result[0][1:]))
    waived = read_waivers(read_table())
    for mutant, outcome in results:
        if outcome == "survived" and mutant in waived:
            log(f"{mutant}: survivor waived, {waived[mutant]}")
    results = [(m, "waived" if o == "survived" and m in waived else o) for m, o in results]
    counted = ("killed", "waived", "proved equivalent")
    killed = sum(1 for _, o in results if o in counted)
    proved = sum(1 for _, o in results if o == "proved equivalent")
    excluded = [m for m, o in results if o in ("does not build", "line gone")]
    survived = [m for m, o in results if o not in counted + ("does not build", "line gone")]
    for mutant in excluded:
        log(f"left out of the count, does not build or its line is gone: {mutant}")
    for mutant in survived:
        log(f"not killed: {mutant}")
    print(f"mutants: {killed} killed or waived ({proved} proved equivalent), "
          f"{len(survived)} survived, {len(excluded)} left out")
    return 0 if not survived else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--ci", action="store_true", help="only the units listed for CI")
    parser.add_argument("--block", choices=sorted(BLOCKS),
                        help="block whose rows a draw adds (lbist by default), or whose rows a run takes")
    parser.add_argument("--only", metavar="IDS",
                        help="comma-separated rows that a run takes, for example M43,M62")
    args = parser.parse_args()
    if args.action == "draw":
        return draw(args.block or "lbist")
    only = set(args.only.split(",")) if args.only else None
    return run(args.ci, args.block, only)


if __name__ == "__main__":
    sys.exit(main())
