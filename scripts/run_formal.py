#!/usr/bin/env python3
"""Runs the SymbiYosys proofs at small sizes and prints one line per proof."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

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


def proof_depth(sby_path):
    with open(sby_path, encoding="utf-8") as handle:
        text = handle.read()
    mode = re.search(r"^mode\s+(\w+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    if mode and mode.group(1) == "prove" and re.search(r"^abc .*pdr", text, re.M):
        return "unbounded"
    if mode and mode.group(1) == "prove":
        return f"unbounded, induction depth {depth.group(1) if depth else 20}"
    return f"bounded, depth {depth.group(1) if depth else 20}"


def run_proof(name):
    sby_path = os.path.join(FORMAL, f"{name}.sby")
    workdir = os.path.join(BUILD, name)
    start = time.time()
    cmd = ["sby", "-f", "-d", workdir, sby_path]
    try:
        result = subprocess.run(cmd, cwd=FORMAL, capture_output=True, text=True,
                                timeout=PROOF_TIMEOUT)
        output = result.stdout + result.stderr
        match = re.search(r"DONE \((\w+), rc=\d+\)", output)
        status = match.group(1) if match else "ERROR"
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        status = "TIMEOUT"
    with open(os.path.join(BUILD, f"{name}.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if status not in ("PASS", "FAIL"):
        status = "UNKNOWN" if status in ("UNKNOWN", "TIMEOUT") else status
    failed = sorted(set(re.findall(r"failed assertion \S+?\.(\w+)", output)))
    return name, status, proof_depth(sby_path), time.time() - start, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("proofs", nargs="*", help="run only these proofs")
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("KL_JOBS", "4")))
    args = parser.parse_args()

    os.environ["TMPDIR"] = "/tmp"
    names = sorted(os.path.splitext(entry)[0] for entry in os.listdir(FORMAL) if entry.endswith(".sby"))
    if args.proofs:
        missing = [name for name in args.proofs if name not in names]
        if missing:
            log(f"no proof named {' '.join(missing)}")
            return 1
        names = args.proofs
    if not write_small_package():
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
            log(f"{status:8s} {name:10s} {depth}, {seconds:.0f} s{note}")

    failed = [name for name, status in results if status != "PASS"]
    log(f"{len(results) - len(failed)} passed, {len(failed)} failed in {time.time() - start:.0f} s")
    for name in failed:
        log(f"see build/formal/{name}.log and build/formal/{name}/")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
