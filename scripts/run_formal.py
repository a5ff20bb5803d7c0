#!/usr/bin/env python3
"""Runs the SymbiYosys proofs at small sizes and prints one line per proof."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys
import time

import job_slots

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FORMAL = os.path.join(ROOT, "formal")
BUILD = os.path.join(ROOT, "build", "formal")
PROOF_TIMEOUT = 600

# Package sizes for the proofs. The compactor and GLFSR keep their widths,
# and the mask word stays wider than one 32-bit lane so that kl_xmask
# elaborates with two descriptors per word.
SMALL_SIZES = {
    "NumChains": 72,
    "LenWidth": 3,
    "PatWidth": 4,
    "IntvWidth": 2,
    "TableSeeds": 4,
    "FifoSeeds": 4,
    "FifoLevelWidth": 3,
    "MaskSets": 2,
    "MaskRanges": 2,
    "TimeoutWidth": 5,
    "HoldoffWidth": 3,
    "TapCountWidth": 4,
    "SeedRamWords": 8,
    "SeedRamAddrWidth": 3,
    "MaskRamWords": 8,
    "MaskRamAddrWidth": 3,
    "MaskRamDataWidth": 64,
    "MaskDescWord": 4,
    "FifoBaseWord": 4,
}

# Memory BIST package sizes for the proofs: 8 words, 16 columns, short pause
# and wait counters. The key-on TIMEOUT and PAUSE_CYCLES would wrap to 0 at
# these widths, so they take small values instead.
MBIST_SMALL_SIZES = {
    "AddrWidth": 3,
    "ColWidth": 4,
    "PauseWidth": 3,
    "TimeoutWidth": 3,
    "FailCountWidth": 3,
}
MBIST_KEY_ON = {
    "pause_cycles": 2,
    "timeout": 5,
}


def log(msg):
    print(f"formal: {msg}", flush=True)


def write_small_package():
    with open(os.path.join(ROOT, "rtl", "kl_pkg.sv"), encoding="utf-8") as handle:
        text = handle.read()
    for name, value in SMALL_SIZES.items():
        pattern = rf"(localparam int unsigned {name} = )\d+;"
        text, count = re.subn(pattern, rf"\g<1>{value};", text)
        if count != 1:
            log(f"kl_pkg has no single definition of {name}")
            return False
    os.makedirs(BUILD, exist_ok=True)
    with open(os.path.join(BUILD, "kl_pkg.sv"), "w", encoding="utf-8") as handle:
        handle.write(text)
    return True


def write_mbist_package():
    with open(os.path.join(ROOT, "rtl", "kl_mbist_pkg.sv"), encoding="utf-8") as handle:
        text = handle.read()
    for name, value in MBIST_SMALL_SIZES.items():
        pattern = rf"(localparam int unsigned {name} = )\d+;"
        text, count = re.subn(pattern, rf"\g<1>{value};", text)
        if count != 1:
            log(f"kl_mbist_pkg has no single definition of {name}")
            return False
    for field, value in MBIST_KEY_ON.items():
        pattern = rf"(\b{field}: \w+'\()\d+(\))"
        text, count = re.subn(pattern, rf"\g<1>{value}\g<2>", text)
        if count != 1:
            log(f"kl_mbist_pkg has no single key-on value of {field}")
            return False
    os.makedirs(BUILD, exist_ok=True)
    with open(os.path.join(BUILD, "mbist_pkg.sv"), "w", encoding="utf-8") as handle:
        handle.write(text)
    return True


def proof_depth(sby_path):
    with open(sby_path, encoding="utf-8") as handle:
        text = handle.read()
    # Read the mode and depth of every task, where a line may start with the
    # task's name ("prove: depth 4")
    settings = {}
    for task, key, value in re.findall(r"^(?:(\w+):\s*)?(mode|depth)\s+(\w+)", text, re.M):
        settings.setdefault(task, {})[key] = value
    pdr = re.search(r"^abc .*pdr", text, re.M)
    found = []
    for task in settings.values():
        mode = task.get("mode", "bmc")
        depth = task.get("depth", "20")
        if mode == "prove" and pdr:
            found.append("unbounded")
        elif mode == "prove":
            found.append(f"unbounded, induction depth {depth}")
        elif mode == "cover":
            found.append(f"cover depth {depth}")
        else:
            found.append(f"bounded, depth {depth}")
    return "; ".join(dict.fromkeys(found)) or "bounded, depth 20"


def run_proof(name):
    sby_path = os.path.join(FORMAL, f"{name}.sby")
    workdir = os.path.join(BUILD, name)
    # A proof with several tasks gets one work folder per task, and passes
    # only when every task passes
    with open(sby_path, encoding="utf-8") as handle:
        tasks = re.search(r"^\[tasks\]\n((?:[ \t]*\w+[ \t]*\n)+)", handle.read(), re.M)
    start = time.time()
    try:
        # Run each task in a slot of its own where one is free, and start the
        # time limit once the proof holds its slots
        with job_slots.hold(len(tasks.group(1).split()) if tasks else 1) as count:
            cmd = ["sby", "-f", "-j", str(count), "--prefix" if tasks else "-d", workdir, sby_path]
            start = time.time()
            result = subprocess.run(cmd, cwd=FORMAL, capture_output=True, text=True,
                                    timeout=PROOF_TIMEOUT)
        output = result.stdout + result.stderr
        done = re.findall(r"DONE \((\w+), rc=\d+\)", output)
        failing = [status for status in done if status != "PASS"]
        status = (failing[0] if failing else "PASS") if done else "ERROR"
        if status == "PASS" and result.returncode != 0:
            status = "ERROR"
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        status = "TIMEOUT"
    except OSError as exc:
        output = f"cannot run sby: {exc}\n"
        status = "ERROR"
    with open(os.path.join(BUILD, f"{name}.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if status not in ("PASS", "FAIL"):
        status = "UNKNOWN" if status in ("UNKNOWN", "TIMEOUT") else status
    failed = sorted(set(re.findall(r"failed assertion \S+?\.(\w+)", output)))
    return name, status, proof_depth(sby_path), time.time() - start, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("proofs", nargs="*", help="run only these proofs, or shell patterns such as mbist_*")
    parser.add_argument("-j", "--jobs", type=int, default=job_slots.jobs(),
                        help="parallel proofs, the number of usable cores by default")
    args = parser.parse_args()

    os.environ["TMPDIR"] = "/tmp"
    names = sorted(os.path.splitext(entry)[0] for entry in os.listdir(FORMAL) if entry.endswith(".sby"))
    if args.proofs:
        missing = [pattern for pattern in args.proofs if not fnmatch.filter(names, pattern)]
        if missing:
            log(f"no proof named {' '.join(missing)}")
            return 1
        names = [name for name in names if any(fnmatch.fnmatch(name, pattern) for pattern in args.proofs)]
    if not write_small_package() or not write_mbist_package():
        return 1

    log(f"running {len(names)} proofs on {args.jobs} workers, {PROOF_TIMEOUT} s each")
    start = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, name) for name in names]
        for future in concurrent.futures.as_completed(futures):
            name, status, depth, seconds, failed = future.result()
            results.append((name, status))
            note = f", failed {' '.join(failed)}" if failed else ""
            log(f"{status:8s} {name:13s} {depth}, {seconds:.0f} s{note}")

    failed = [name for name, status in results if status != "PASS"]
    log(f"{len(results) - len(failed)} passed, {len(failed)} failed in {time.time() - start:.0f} s")
    for name in failed:
        log(f"see build/formal/{name}.log and build/formal/{name}*/")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
