#!/usr/bin/env python3
"""Regression runner: builds the testbenches and runs every listed test."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import time

import job_slots
import verilator_build

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build")
COVERAGE = os.path.join(BUILD, "coverage")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
KNOWN = os.path.join(CASES, "known_failures.list")
TEST_TIMEOUT = 1500
# The capture count faults build a whole LBIST testbench of their own
LONG_TIMEOUTS = {"unit_bfm_faults": 3600}

# Top-level testbenches: how each is built, and the lists of its tests
BENCHES = {
    "top": {
        "title": "top-level testbench",
        "top": "kl_tb",
        "obj": os.path.join(BUILD, "tb", "obj"),
        "prefix": "",
        "lists": ["regression.list"],
        "sources": [
            # Unroll the 400-chain loops so that the compactor taps fold to constants
            "--unroll-count", "400", "--unroll-stmts", "60000",
            "-Irtl", "-f", "rtl/kl_rtl.f", "-f", "dv/models.f", "-f", "dv/tb.f",
        ],
        "coverage": "dv/tb/kl_coverage.vlt",
    },
    "mtop": {
        "title": "memory BIST testbench",
        "top": "kl_mbist_tb",
        "obj": os.path.join(BUILD, "mbist_tb", "obj"),
        "prefix": "mbist_",
        "lists": ["mbist_regression.list", "mbist_repair.list"],
        "sources": ["-Irtl", "-Idv/mbist/tests", "-f", "rtl/kl_mbist_rtl.f", "-f", "dv/mbist/tb.f"],
        "coverage": "dv/mbist/tb/kl_mbist_coverage.vlt",
    },
    # Built only once its testbench and its list are in the tree
    "ssn": {
        "title": "streaming-scan testbench",
        "top": "kl_ssn_tb",
        "obj": os.path.join(BUILD, "ssn_tb", "obj"),
        "prefix": "ssn_",
        "lists": ["ssn_regression.list"],
        "requires": ["dv/ssn/tb.f", "dv/tests/cases/ssn_regression.list"],
        "sources": [
            "--unroll-count", "400", "--unroll-stmts", "60000",
            "-Irtl", "-f", "rtl/kl_ssn_rtl.f", "-f", "rtl/kl_rtl.f", "-f", "dv/models.f",
            "-f", "dv/ssn/tb.f", "dv/ssn/tb/kl_ssn_tb.vlt",
        ],
        "coverage": "dv/ssn/tb/kl_ssn_coverage.vlt",
    },
}
# Coverage run lists, one per block, chosen by the run's name
RUN_LISTS = (("runs_mbist.txt", ("mbist_", "unit_mbist_")), ("runs_ssn.txt", ("ssn_", "unit_ssn_")),
             ("runs.txt", ()))

print_lock = threading.Lock()


def log(msg):
    with print_lock:
        print(f"run_tests: {msg}", flush=True)


def jobs():
    return job_slots.jobs()


def coverage_on():
    return os.environ.get("KL_COVERAGE", "1") != "0"


def binary(kind):
    bench = BENCHES[kind]
    return os.path.join(bench["obj"], "V" + bench["top"])


def bench_present(kind):
    return all(os.path.exists(os.path.join(ROOT, path)) for path in BENCHES[kind].get("requires", []))


def build(kind):
    bench = BENCHES[kind]
    obj = bench["obj"]
    label = bench["title"]
    # Build with as many jobs as there are free slots, the LBIST bench first
    with job_slots.hold(jobs(), urgent=kind == "top") as count:
        log(f"building the {label}{' with coverage' if coverage_on() else ''} on {count} jobs")
        start = time.time()
        args = [
            "--assert", "-Wno-fatal", "-O2", "--x-assign", "unique", "--x-initial", "unique",
        ] + bench["sources"] + ["--top-module", bench["top"], "-Mdir", obj, "-j", str(count)]
        if coverage_on():
            args += ["--coverage-line", "--coverage-user", bench["coverage"]]
        # A mutant build reuses the files of earlier builds that the mutant
        # leaves alone, which needs one C++ file per generated file
        elif "OBJCACHE" in job_slots.compiler_cache_env():
            args += ["--output-groups", "0"]
        # Verilator makes the object folder but not its parents
        os.makedirs(obj, exist_ok=True)
        code, output = verilator_build.build(args, ROOT)
    with open(os.path.join(os.path.dirname(obj), "build.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if code != 0:
        log(f"{label} build failed, last lines:")
        with print_lock:
            print("\n".join(output.splitlines()[-40:]), flush=True)
        return False
    log(f"{label} built in {time.time() - start:.0f} s")
    return True


def block_runs(name):
    return next(file_name for file_name, prefixes in RUN_LISTS
                if not prefixes or name.startswith(prefixes))


def read_list(path):
    entries = []
    if not os.path.exists(path):
        return entries
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line.split())
    return entries


def run_one(kind, name, cmd, log_path):
    limit = LONG_TIMEOUTS.get(name, TEST_TIMEOUT)
    urgent = name in LONG_TIMEOUTS or "+long" in cmd
    # The wall-clock limit starts once the run holds its slot
    with job_slots.hold(urgent=urgent) as count:
        start = time.time()
        env = job_slots.child_env(count, job_slots.compiler_cache_env())
        try:
            result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                                    timeout=limit, env=env)
            output = result.stdout + result.stderr
            code = result.returncode
        except subprocess.TimeoutExpired as exc:
            output = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) \
                else (exc.stdout or "")
            output += f"\nrun_tests: wall-clock limit of {limit} s reached\n"
            code = -1
        except OSError as exc:
            output = f"run_tests: cannot run {cmd[0]}: {exc}\n"
            code = -1
        seconds = time.time() - start
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(output)
    if kind in BENCHES:
        passed = code == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    else:
        match = re.findall(r"^(?:\S+: )?(\d+) passed, (\d+) failed", output, re.M)
        passed = code == 0 and bool(match) and int(match[-1][1]) == 0 and int(match[-1][0]) > 0
    measures = [line for line in output.splitlines() if line.startswith("MEASURE")]
    return name, passed, seconds, measures, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="*", help="run only these tests")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", nargs="*", choices=sorted(BENCHES), metavar="BENCH",
                        help="build the top-level testbenches only, or the named ones of "
                             + ", ".join(sorted(BENCHES)))
    args = parser.parse_args()

    os.makedirs(os.path.join(BUILD, "logs"), exist_ok=True)
    present = [kind for kind in BENCHES if bench_present(kind)]
    if args.build_only is not None:
        kinds = args.build_only or present
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(kinds)) as pool:
            results = list(pool.map(build, kinds))
        return 0 if all(results) else 1

    known = {entry[0] for entry in read_list(KNOWN)}
    work = []

    # Unit benches and the model self-test
    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit_script in sorted(
            [os.path.join("dv", "unit", d, "run.sh") for d in
             (os.listdir(unit_root) if os.path.isdir(unit_root) else [])]
            + [os.path.join("dv", "model", "run_selftest.sh"), os.path.join("dv", "xtb", "run.sh")]):
        if os.path.exists(os.path.join(ROOT, unit_script)):
            name = "unit_" + os.path.basename(os.path.dirname(unit_script))
            work.append(("unit", name, ["bash", unit_script]))

    # Top-level tests of each testbench, named with its prefix
    for kind in present:
        bench = BENCHES[kind]
        lists = [os.path.join(CASES, name) for name in bench["lists"]]
        entries = [entry for path in lists for entry in read_list(path)]
        if kind == "top" and not entries:
            log(f"no tests listed in {os.path.relpath(lists[0], ROOT)}")
        for entry in entries:
            name = entry[0]
            # Name a repeated test by its plusargs, so every run keeps its own log
            suffix = "".join(re.sub(r"[^A-Za-z0-9]+", "_", arg) for arg in entry[1:] if arg != "+long")
            label = bench["prefix"] + name + suffix
            cmd = [binary(kind), f"+test={name}"] + entry[1:]
            if coverage_on():
                cmd.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, label + '.dat')}")
            work.append((kind, label, cmd))

    if args.only:
        work = [item for item in work
                if item[1] in args.only
                or (item[0] in BENCHES and item[2][1][len("+test="):] in args.only)]

    # Drop the coverage data of the runs that follow and list the runs that leave some
    os.makedirs(COVERAGE, exist_ok=True)
    labels = {item[1] for item in work}
    for name in os.listdir(COVERAGE):
        if name.endswith(".dat") and (not args.only or name[:-len(".dat")] in labels):
            os.remove(os.path.join(COVERAGE, name))
    # The capture-count faults run a deliberately broken testbench, so their
    # runs leave no coverage data
    # The model self-test of the memory BIST runs no RTL
    measured = [name for kind, name, _ in work
                if (kind in BENCHES and coverage_on())
                or (os.path.isdir(os.path.join(unit_root, name[len("unit_"):]))
                    and name not in ("unit_bfm_faults", "unit_mbist_model"))]
    for file_name, prefixes in RUN_LISTS:
        names = [name for name in measured if block_runs(name) == file_name]
        if file_name == "runs_ssn.txt" and not names and "ssn" not in present:
            continue
        with open(os.path.join(COVERAGE, file_name), "w", encoding="utf-8") as handle:
            handle.write(f"# {'partial' if args.only else 'full'} regression\n")
            handle.writelines(f"{name}\n" for name in names)

    # Drop signature streams of earlier runs
    stream_dir = os.path.join(BUILD, "tb")
    if any(item[0] == "top" for item in work) and os.path.isdir(stream_dir):
        for name in os.listdir(stream_dir):
            if name.endswith(".streams"):
                os.remove(os.path.join(stream_dir, name))

    results = []

    def report(future, name):
        try:
            name, passed, seconds, measures, log_path = future.result()
        except Exception as exc:
            name, passed, seconds, measures, log_path = name, False, 0.0, [], f"crashed: {exc}"
        state = "PASS" if passed else ("KNOWN FAIL" if name in known else "FAIL")
        with print_lock:
            print(f"run_tests: {state:10s} {name} ({seconds:.0f} s)", flush=True)
            for line in measures:
                print(f"    {line}", flush=True)
            results.append((name, passed, seconds, measures, log_path))

    def submit(pool, items):
        futures = []
        for kind, name, cmd in items:
            log_path = os.path.join(BUILD, "logs", f"{name}.log")
            # A long run skips the queue and waits for the next free slot
            queue = long_pool if "+long" in cmd else pool
            future = queue.submit(run_one, kind, name, cmd, log_path)
            future.add_done_callback(lambda done, name=name: report(done, name))
            futures.append(future)
        return futures

    # Start the unit benches at once and each top-level list when its
    # testbench is built, because the slowest run bounds the regression
    kinds = [kind for kind in BENCHES if any(item[0] == kind for item in work)]
    long_runs = sum(1 for item in work if "+long" in item[2])
    log(f"running {len(work)} tests on {jobs()} workers")
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs()) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, long_runs)) as long_pool:
        units = sorted((item for item in work if item[0] == "unit"),
                       key=lambda item: item[1] not in LONG_TIMEOUTS)
        futures = submit(pool, units)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(kinds))) as builders:
            building = {builders.submit(lambda kind: args.no_build or build(kind), kind): kind
                        for kind in kinds}
            for done in concurrent.futures.as_completed(building):
                kind = building[done]
                items = [item for item in work if item[0] == kind]
                if done.result():
                    futures += submit(pool, items)
                else:
                    with print_lock:
                        results.extend((name, False, 0.0, [], "build failed") for _, name, _ in items)
        concurrent.futures.wait(futures)

    # Signature streams against galois
    streams = sorted(f for f in os.listdir(stream_dir)
                     if f.endswith(".streams")) if os.path.isdir(stream_dir) else []
    for stream in streams:
        path = os.path.join(stream_dir, stream)
        name = "galois_" + stream[:-len(".streams")]
        log_path = os.path.join(BUILD, "logs", f"{name}.log")
        outcome = run_one("unit", name, [sys.executable, "scripts/check_signatures.py", path], log_path)
        log(f"{'PASS' if outcome[1] else 'FAIL':10s} {name}")
        results.append(outcome)

    failed = [r for r in results if not r[1] and r[0] not in known]
    known_failed = [r for r in results if not r[1] and r[0] in known]
    fixed = [r for r in results if r[1] and r[0] in known]
    passed = [r for r in results if r[1]]
    for name, _, _, _, log_path in failed:
        log(f"failed: {name}, log {os.path.relpath(log_path, ROOT) if os.path.isabs(log_path) else log_path}")
    for name, _, _, _, _ in known_failed:
        log(f"known failure (listed in the README known issues): {name}")
    for name, _, _, _, _ in fixed:
        log(f"known failure now passes, remove it from the list: {name}")
    if not results:
        log("no test ran")
        print("0 passed, 1 failed")
        return 1
    log(f"{len(known_failed)} known failures")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
