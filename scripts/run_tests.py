#!/usr/bin/env python3
"""Regression runner: builds the testbenches and runs every listed test."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build")
TB_OBJ = os.path.join(BUILD, "tb", "obj")
MBIST_TB_OBJ = os.path.join(BUILD, "mbist_tb", "obj")
COVERAGE = os.path.join(BUILD, "coverage")
REGRESSION = os.path.join(ROOT, "dv", "tests", "cases", "regression.list")
MBIST_REGRESSION = [os.path.join(ROOT, "dv", "tests", "cases", name)
                    for name in ("mbist_regression.list", "mbist_repair.list")]
KNOWN = os.path.join(ROOT, "dv", "tests", "cases", "known_failures.list")
TEST_TIMEOUT = 1500
# The capture count faults build a whole LBIST testbench of their own, which
# takes most of the usual limit on a loaded machine
LONG_TIMEOUTS = {"unit_bfm_faults": 3600}


def log(msg):
    print(f"run_tests: {msg}", flush=True)


def jobs():
    return int(os.environ.get("KL_JOBS", "0")) or max(1, os.cpu_count() or 1)


def coverage_on():
    return os.environ.get("KL_COVERAGE", "1") != "0"


def verilator_build():
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "-O2", "--x-assign", "unique", "--x-initial", "unique",
        # Unroll the 400-chain loops so that the compactor taps fold to constants
        "--unroll-count", "400", "--unroll-stmts", "60000",
        "-Irtl", "-f", "rtl/kl_rtl.f", "-f", "dv/models.f", "-f", "dv/tb.f",
        "--top-module", "kl_tb", "-Mdir", TB_OBJ, "-j", str(jobs()),
    ]
    if coverage_on():
        cmd += ["--coverage-line", "--coverage-user", "dv/tb/kl_coverage.vlt"]
    return build("top-level testbench", cmd, TB_OBJ)


def mbist_build():
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "-O2", "--x-assign", "unique", "--x-initial", "unique",
        "-Irtl", "-Idv/mbist/tests", "-f", "rtl/kl_mbist_rtl.f", "-f", "dv/mbist/tb.f",
        "--top-module", "kl_mbist_tb", "-Mdir", MBIST_TB_OBJ, "-j", str(jobs()),
    ]
    if coverage_on():
        cmd += ["--coverage-line", "--coverage-user", "dv/mbist/tb/kl_mbist_coverage.vlt"]
    return build("memory BIST testbench", cmd, MBIST_TB_OBJ)


def build(label, cmd, obj):
    log(f"building the {label}{' with coverage' if coverage_on() else ''}")
    start = time.time()
    # Verilator makes the object folder but not its parents
    os.makedirs(obj, exist_ok=True)
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    with open(os.path.join(os.path.dirname(obj), "build.log"), "w", encoding="utf-8") as handle:
        handle.write(result.stdout)
        handle.write(result.stderr)
    if result.returncode != 0:
        log(f"{label} build failed, last lines:")
        print("\n".join((result.stdout + result.stderr).splitlines()[-40:]))
        return False
    log(f"{label} built in {time.time() - start:.0f} s")
    return True


def is_mbist(name):
    return name.startswith("mbist_") or name.startswith("unit_mbist_")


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
    start = time.time()
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                                timeout=LONG_TIMEOUTS.get(name, TEST_TIMEOUT))
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as exc:
        output = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) \
            else (exc.stdout or "")
        output += f"\nrun_tests: wall-clock limit of {LONG_TIMEOUTS.get(name, TEST_TIMEOUT)} s reached\n"
        code = -1
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(output)
    if kind in ("top", "mtop"):
        passed = code == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    else:
        match = re.findall(r"^(?:\S+: )?(\d+) passed, (\d+) failed", output, re.M)
        passed = code == 0 and bool(match) and int(match[-1][1]) == 0 and int(match[-1][0]) > 0
    measures = [line for line in output.splitlines() if line.startswith("MEASURE")]
    return name, passed, time.time() - start, measures, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="*", help="run only these tests")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", action="store_true", help="build the two top-level testbenches only")
    args = parser.parse_args()

    os.makedirs(os.path.join(BUILD, "logs"), exist_ok=True)
    if args.build_only:
        with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
            results = list(pool.map(lambda function: function(), (verilator_build, mbist_build)))
        return 0 if all(results) else 1

    known = {entry[0] for entry in read_list(KNOWN)}
    work = []

    # Unit benches and the model self-test
    for unit_script in sorted(
            [os.path.join("dv", "unit", d, "run.sh") for d in
             (os.listdir(os.path.join(ROOT, "dv", "unit")) if os.path.isdir(os.path.join(ROOT, "dv", "unit")) else [])]
            + [os.path.join("dv", "model", "run_selftest.sh"), os.path.join("dv", "xtb", "run.sh")]):
        if os.path.exists(os.path.join(ROOT, unit_script)):
            name = "unit_" + os.path.basename(os.path.dirname(unit_script))
            work.append(("unit", name, ["bash", unit_script]))

    # Top-level tests
    entries = read_list(REGRESSION)
    if not entries:
        log(f"no tests listed in {os.path.relpath(REGRESSION, ROOT)}")
    for entry in entries:
        name = entry[0]
        # Name a repeated test by its plusargs, so every run keeps its own log
        suffix = "".join(re.sub(r"[^A-Za-z0-9]+", "_", arg) for arg in entry[1:] if arg != "+long")
        label = name + suffix if suffix else name
        cmd = [os.path.join(TB_OBJ, "Vkl_tb"), f"+test={name}"] + entry[1:]
        if coverage_on():
            cmd.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, label + '.dat')}")
        work.append(("top", label, cmd))

    # Memory BIST top-level tests, named with a prefix of their own
    for entry in [e for path in MBIST_REGRESSION for e in read_list(path)]:
        name = entry[0]
        suffix = "".join(re.sub(r"[^A-Za-z0-9]+", "_", arg) for arg in entry[1:] if arg != "+long")
        label = "mbist_" + name + suffix
        cmd = [os.path.join(MBIST_TB_OBJ, "Vkl_mbist_tb"), f"+test={name}"] + entry[1:]
        if coverage_on():
            cmd.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, label + '.dat')}")
        work.append(("mtop", label, cmd))

    if args.only:
        work = [item for item in work
                if item[1] in args.only
                or (item[0] in ("top", "mtop") and item[2][1][len("+test="):] in args.only)]

    # Build the two testbenches side by side, because the LBIST build is
    # bound by one large C++ file
    built = {"top": True, "mtop": True}
    if not args.no_build:
        builders = {kind: function for kind, function in (("top", verilator_build),
                                                          ("mtop", mbist_build))
                    if any(item[0] == kind for item in work)}
        with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
            futures = {kind: pool.submit(function) for kind, function in builders.items()}
            for kind, future in futures.items():
                built[kind] = future.result()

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
                if (kind in ("top", "mtop") and coverage_on())
                or (os.path.isdir(os.path.join(ROOT, "dv", "unit", name[len("unit_"):]))
                    and name not in ("unit_bfm_faults", "unit_mbist_model"))]
    for file_name, block in (("runs.txt", False), ("runs_mbist.txt", True)):
        with open(os.path.join(COVERAGE, file_name), "w", encoding="utf-8") as handle:
            handle.write(f"# {'partial' if args.only else 'full'} regression\n")
            handle.writelines(f"{name}\n" for name in measured if is_mbist(name) == block)

    results = []
    for kind in ("top", "mtop"):
        if not built[kind]:
            for item_kind, name, _ in work:
                if item_kind == kind:
                    results.append((name, False, 0.0, [], "build failed"))
            work = [item for item in work if item[0] != kind]

    # Drop signature streams of earlier runs
    stream_dir = os.path.join(BUILD, "tb")
    if any(item[0] == "top" for item in work) and os.path.isdir(stream_dir):
        for name in os.listdir(stream_dir):
            if name.endswith(".streams"):
                os.remove(os.path.join(stream_dir, name))

    # Start the long runs first, because the slowest one bounds the regression
    work.sort(key=lambda item: item[0] != "top" or "+long" not in item[2])
    log(f"running {len(work)} tests on {jobs()} workers")
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs()) as pool:
        futures = []
        for kind, name, cmd in work:
            log_path = os.path.join(BUILD, "logs", f"{name}.log")
            futures.append(pool.submit(run_one, kind, name, cmd, log_path))
        for future in concurrent.futures.as_completed(futures):
            name, passed, seconds, measures, log_path = future.result()
            state = "PASS" if passed else ("KNOWN FAIL" if name in known else "FAIL")
            log(f"{state:10s} {name} ({seconds:.0f} s)")
            for line in measures:
                print(f"    {line}", flush=True)
            results.append((name, passed, seconds, measures, log_path))

    # Signature streams against galois
    streams = sorted(f for f in os.listdir(os.path.join(BUILD, "tb"))
                     if f.endswith(".streams")) if os.path.isdir(os.path.join(BUILD, "tb")) else []
    for stream in streams:
        path = os.path.join(BUILD, "tb", stream)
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
