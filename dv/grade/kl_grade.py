# Sample logic fault grading steps

import argparse
import json
import os
import sys
import time

import numpy as np

import kl_cubes
import kl_faults
import kl_miter

SEED_BITS = 64
MAX_SEEDS = 32
FILLS = 64
RANDOM_PATTERNS = 16384
STUCK_TARGET = 98.0
TRANSITION_TARGET = 85.0


def log(message):
    print(f"kl_grade: {message}", flush=True)


def open_netlist(args, sims):
    masked = [int(c) for c in args.masked_chains.split(",") if c] if args.masked_chains else []
    start = time.time()
    netlist = kl_faults.Netlist(args.netlist, sims, masked)
    log(f"netlist {len(netlist.sites)} fault sites, {len(masked)} masked chains, "
        f"{time.time() - start:.1f} s")
    return netlist


def fault_list(netlist, kinds):
    return [(line, kind) for line in netlist.sites for kind in kinds]


def cmd_simulate(args):
    cells = kl_faults.read_patterns(args.patterns)
    log(f"{cells.shape[1]} patterns from {args.patterns}")
    netlist = open_netlist(args, cells.shape[1])
    transition = args.kind == "transition"
    kinds = kl_faults.TRANSITION_TYPES if transition else kl_faults.STUCK_TYPES
    faults = fault_list(netlist, kinds)
    start = time.time()
    detected = set(netlist.fault_sim(cells, faults, transition))
    remaining = [f for f in faults if f not in detected]
    log(f"{args.kind}: {len(detected)} of {len(faults)} faults detected by "
        f"{cells.shape[1]} patterns, {time.time() - start:.1f} s")
    with open(args.out, "w") as stream:
        json.dump({"kind": args.kind, "total": len(faults), "patterns": cells.shape[1],
                   "remaining": remaining}, stream)


def stuck_value(kind):
    return 0 if kind in ("sa0", "str") else 1


def load_remaining(path, netlist):
    with open(path) as stream:
        data = json.load(stream)
    sites = set(netlist.sites)
    return data, [tuple(f) for f in data["remaining"] if f[0] in sites]


def detection(netlist, cells, faults):
    """Per-pattern detection of each fault, as booleans over the patterns."""
    good = netlist.load(cells)
    result = {}
    for line, kind in faults:
        diff = netlist.detects(good, line, stuck_value(kind))
        bits = np.zeros(cells.shape[1], dtype=bool)
        if diff is not None:
            bits = np.unpackbits(diff, bitorder="little")[: cells.shape[1]].astype(bool)
        result[(line, kind)] = bits
    return result


def fill_patterns(system, rows, rng):
    seeds = [system.solve(SEED_BITS, rng) for _ in range(FILLS)]
    cells = np.stack([kl_cubes.seed_cells(seed, rows) for seed in seeds], axis=1)
    return seeds, cells


def check_cube(netlist, fault, system, rows, rng):
    """Seed equations of a cube whose fills detect the fault, else None."""
    seed_system = kl_cubes.LinearSystem()
    equations = kl_cubes.to_seed_space(system, rows)
    if not all(seed_system.add(row, value) for row, value in equations):
        return "unsolvable"
    _, cells = fill_patterns(seed_system, rows, rng)
    if detection(netlist, cells, [fault])[fault].any():
        return system, equations
    return None


def cmd_topoff(args):
    unit = kl_faults.read_patterns(args.unit)
    if unit.shape[1] != SEED_BITS:
        raise SystemExit(f"kl_grade: {args.unit} holds {unit.shape[1]} patterns, not 64")
    rows = kl_cubes.cell_map(unit)
    netlist = open_netlist(args, FILLS)
    _, remaining = load_remaining(args.remaining, netlist)
    finder = kl_cubes.CubeFinder(netlist)
    rng = kl_cubes.new_rng(1)
    log(f"deriving cubes for {len(remaining)} faults left by the random patterns")

    # Derive and check one cube per fault
    cubes, undetectable, aborted, solve_failures = [], [], [], 0
    for fault in remaining:
        line, kind = fault
        stuck = stuck_value(kind)
        accepted = None
        for system in finder.cubes(line, stuck):
            accepted = check_cube(netlist, fault, system, rows, rng)
            if accepted == "unsolvable":
                solve_failures += 1
                accepted = None
            if accepted is not None:
                break
        if accepted is None:
            status, system = kl_cubes.exhaustive(netlist, line, stuck)
            if status is False:
                undetectable.append(fault)
                continue
            if status:
                accepted = check_cube(netlist, fault, system, rows, rng)
                if accepted == "unsolvable":
                    solve_failures += 1
                    accepted = None
        if accepted is None:
            aborted.append(fault)
            continue
        cubes.append({"fault": fault, "equations": accepted[1], "care": len(accepted[0]),
                      "cells": kl_cubes.cube_cells(accepted[0])})
    care = [c["care"] for c in cubes]
    log(f"{len(cubes)} cubes, care bits per cube min {min(care, default=0)} "
        f"mean {np.mean(care) if care else 0:.1f} max {max(care, default=0)}")
    log(f"{solve_failures} cube solve failures, {len(aborted)} faults without a cube, "
        f"{len(undetectable)} faults with an empty fault derivative")

    # Merge compatible cubes in seed space, each into the group it adds fewest equations to
    groups = []
    for cube in sorted(cubes, key=lambda c: -c["care"]):
        best = None
        for group in groups:
            trial = group["system"].copy()
            if all(trial.add(row, value) for row, value in cube["equations"]):
                growth = len(trial) - len(group["system"])
                if best is None or growth < best[0]:
                    best = (growth, group, trial)
        if best is None:
            system = kl_cubes.LinearSystem()
            for row, value in cube["equations"]:
                system.add(row, value)
            groups.append({"system": system, "members": [cube]})
        else:
            best[1]["system"] = best[2]
            best[1]["members"].append(cube)
    groups.sort(key=lambda g: -len(g["members"]))
    dropped = groups[MAX_SEEDS:]
    groups = groups[:MAX_SEEDS]
    log(f"{len(cubes)} cubes merged into {len(groups) + len(dropped)} groups, "
        f"{len(dropped)} groups over the {MAX_SEEDS}-seed budget")

    # Pick the fill of each seed that detects most of its members
    seeds = []
    for number, group in enumerate(groups):
        members = [tuple(c["fault"]) for c in group["members"]]
        candidates, cells = fill_patterns(group["system"], rows, rng)
        hits = detection(netlist, cells, members)
        score = np.sum([hits[f] for f in members], axis=0)
        best = int(np.argmax(score))
        seeds.append(candidates[best])
        log(f"seed {number + 1}: {candidates[best]:016x}, {len(group['system'])} equations, "
            f"{len(members)} cubes, {int(score[best])} detected")

    with open(f"{args.out_dir}/topoff_seeds.txt", "w") as stream:
        stream.writelines(f"{seed:016x}\n" for seed in seeds)
    with open(f"{args.out_dir}/topoff.json", "w") as stream:
        json.dump({"seeds": [f"{s:016x}" for s in seeds], "undetectable": undetectable,
                   "aborted": aborted, "solve_failures": solve_failures,
                   "over_budget": [c["fault"] for g in dropped for c in g["members"]],
                   "care": care}, stream)

    # Miter for the faults called undetectable
    if undetectable:
        miter_dir = f"{args.out_dir}/miter"
        os.makedirs(miter_dir, exist_ok=True)
        faults = [(line, stuck_value(kind)) for line, kind in undetectable]
        with open(f"{miter_dir}/kl_sample_logic_faulty.v", "w") as stream:
            stream.write(kl_miter.netlist_module(netlist, "kl_sample_logic_faulty", faults, True))
        with open(f"{miter_dir}/kl_grade_miter.sv", "w") as stream:
            stream.write(kl_miter.miter_top(netlist, len(faults)))
        with open(f"{miter_dir}/kl_grade_cells.v", "w") as stream:
            stream.write(kl_miter.cell_models())
        with open(f"{miter_dir}/kl_grade_miter.sby", "w") as stream:
            names = ["kl_grade_cells.v", "kl_sample_logic_faulty.v", "kl_grade_miter.sv"]
            files = [args.netlist] + [f"{miter_dir}/{name}" for name in names]
            stream.write(kl_miter.sby_file([os.path.abspath(f) for f in files]))
        log(f"miter written for {len(faults)} faults")


def cmd_final(args):
    unit = kl_faults.read_patterns(args.unit)
    rows = kl_cubes.cell_map(unit)
    with open(args.topoff) as stream:
        topoff = json.load(stream)
    seeds = [int(seed, 16) for seed in topoff["seeds"]]
    errors = []

    # Check the model's top-off loads against the GF(2) prediction
    cells = np.zeros((kl_faults.NUM_FLOPS, 1), dtype=np.uint8)
    if seeds:
        exported = kl_faults.read_patterns(args.topoff_patterns)
        if exported.shape[1] != RANDOM_PATTERNS + len(seeds):
            errors.append(f"{args.topoff_patterns} holds {exported.shape[1]} patterns")
        cells = exported[:, -len(seeds):]
        predicted = np.stack([kl_cubes.seed_cells(seed, rows) for seed in seeds], axis=1)
        mismatches = int(np.sum(cells != predicted))
        log(f"top-off loads from the model match the GF(2) prediction in "
            f"{cells.size - mismatches} of {cells.size} cells")
        if mismatches:
            errors.append(f"{mismatches} top-off cells differ from the prediction")

    netlist = open_netlist(args, cells.shape[1])
    stuck, stuck_left = load_remaining(args.stuck, netlist)
    transition, transition_left = load_remaining(args.transition, netlist)

    # Proof of the faults called undetectable
    undetectable = [tuple(f) for f in topoff["undetectable"]]
    proven = []
    if undetectable:
        status = "missing"
        try:
            with open(args.miter_status) as stream:
                status = stream.read().split()[0]
        except (OSError, IndexError):
            pass
        log(f"miter over {len(undetectable)} faults: {status}")
        if status == "PASS":
            proven = undetectable
        else:
            errors.append(f"miter proof {status}, its faults stay in the denominator")

    # Top-off patterns on what the random patterns left
    stuck_topoff, transition_topoff = set(), set()
    if seeds:
        stuck_topoff = set(netlist.fault_sim(cells, stuck_left))
        transition_topoff = set(netlist.fault_sim(cells, transition_left, transition=True))
    stuck_missed = [f for f in stuck_left if f not in stuck_topoff and f not in set(proven)]
    transition_missed = [f for f in transition_left if f not in transition_topoff]

    stuck_random = stuck["total"] - len(stuck_left)
    efficiency = (stuck_random + len(stuck_topoff)) / (stuck["total"] - len(proven))
    coverage = (transition["total"] - len(transition_missed)) / transition["total"]
    for kind, missed in (("stuck-at", stuck_missed), ("transition", transition_missed)):
        for line, fault in missed:
            print(f"missed {kind} {fault} {netlist.describe(line)} (line {line})")

    print(f"stuck-at faults            {stuck['total']}")
    print(f"  detected, random         {stuck_random}")
    print(f"  detected, top-off        {len(stuck_topoff)}")
    print(f"  proven undetectable      {len(proven)}")
    print(f"  missed                   {len(stuck_missed)}")
    print(f"  fault efficiency         {100 * efficiency:.2f} % (target {STUCK_TARGET} %)")
    print(f"top-off seeds              {len(seeds)} of {MAX_SEEDS}")
    print(f"  cubes, care bits         {len(topoff['care'])}, min {min(topoff['care'], default=0)}"
          f" max {max(topoff['care'], default=0)}")
    print(f"  solve failures           {topoff['solve_failures']}")
    print(f"  faults without a cube    {len(topoff['aborted'])}")
    print(f"  cubes over seed budget   {len(topoff['over_budget'])}")
    print(f"transition faults (LOC)    {transition['total']}")
    print(f"  detected, random         {transition['total'] - len(transition_left)}")
    print(f"  detected, top-off        {len(transition_topoff)}")
    print(f"  coverage                 {100 * coverage:.2f} % (target {TRANSITION_TARGET} %)")

    if efficiency * 100 < STUCK_TARGET:
        errors.append("stuck-at fault efficiency below target")
    if coverage * 100 < TRANSITION_TARGET:
        errors.append("transition coverage below target")
    for error in errors:
        log(f"FAIL: {error}")
    return 1 if errors else 0


def cmd_patch(args):
    """Patched netlist copies of random stuck-at faults with kyupy's verdicts."""
    cells = kl_faults.read_patterns(args.patterns)[:, : args.pattern_count]
    netlist = open_netlist(args, cells.shape[1])
    faults = fault_list(netlist, kl_faults.STUCK_TYPES)
    chosen = kl_cubes.new_rng(args.seed).sample(range(len(faults)), args.count)
    detected = set(netlist.fault_sim(cells, [faults[i] for i in chosen]))
    os.makedirs(args.out_dir, exist_ok=True)
    verdicts = []
    for index in chosen:
        line, kind = faults[index]
        path = f"{args.out_dir}/fault_{index}.v"
        with open(path, "w") as stream:
            stream.write(kl_miter.netlist_module(netlist, "kl_sample_logic",
                                                 [(line, stuck_value(kind))], False))
        verdicts.append({"fault": index, "line": line, "kind": kind, "netlist": path,
                         "detected": (line, kind) in detected})
    with open(f"{args.out_dir}/verdicts.json", "w") as stream:
        json.dump({"patterns": cells.shape[1], "verdicts": verdicts}, stream, indent=1)
    log(f"{len(chosen)} patched netlists, {len(detected)} detected by the first "
        f"{cells.shape[1]} patterns")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--masked-chains", default="")
    commands = parser.add_subparsers(dest="command", required=True)

    simulate = commands.add_parser("simulate")
    simulate.add_argument("--kind", choices=("stuck", "transition"), required=True)
    simulate.add_argument("--patterns", required=True)
    simulate.add_argument("--out", required=True)

    topoff = commands.add_parser("topoff")
    topoff.add_argument("--remaining", required=True)
    topoff.add_argument("--unit", required=True)
    topoff.add_argument("--out-dir", required=True)

    final = commands.add_parser("final")
    final.add_argument("--stuck", required=True)
    final.add_argument("--transition", required=True)
    final.add_argument("--unit", required=True)
    final.add_argument("--topoff", required=True)
    final.add_argument("--topoff-patterns", required=True)
    final.add_argument("--miter-status", required=True)

    patch = commands.add_parser("patch")
    patch.add_argument("--patterns", required=True)
    patch.add_argument("--pattern-count", type=int, default=8)
    patch.add_argument("--count", type=int, default=200)
    patch.add_argument("--seed", type=int, default=1)
    patch.add_argument("--out-dir", required=True)

    args = parser.parse_args()
    commands = {"simulate": cmd_simulate, "topoff": cmd_topoff, "final": cmd_final,
                "patch": cmd_patch}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
