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
MITER_TIMEOUT = 900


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

    # Merge compatible cubes and keep the largest groups as seeds
    groups = merge_cubes(cubes)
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

    records = []
    for number, group in enumerate(groups + dropped):
        for cube in group["members"]:
            records.append({"fault": cube["fault"], "care": cube["care"], "cells": cube["cells"],
                            "group": number + 1, "seeded": number < MAX_SEEDS})
    with open(f"{args.out_dir}/topoff_seeds.txt", "w") as stream:
        stream.writelines(f"{seed:016x}\n" for seed in seeds)
    with open(f"{args.out_dir}/topoff.json", "w") as stream:
        json.dump({"seeds": [f"{s:016x}" for s in seeds], "undetectable": undetectable,
                   "aborted": aborted, "solve_failures": solve_failures,
                   "groups": len(groups) + len(dropped), "cubes": records,
                   "care": care}, stream)


def merge_cubes(cubes):
    """Merge compatible cubes in seed space, each into the group it grows least."""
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
    return groups


def check_transition(netlist, fault, system, rows, rng):
    """Seed equations of a launch-on-capture cube whose fills detect the fault."""
    seed_system = kl_cubes.LinearSystem()
    equations = kl_cubes.to_seed_space(system, rows)
    if not all(seed_system.add(row, value) for row, value in equations):
        return None
    _, cells = fill_patterns(seed_system, rows, rng)
    if netlist.fault_sim(cells, [fault], transition=True):
        return equations
    return None


def widen(cells):
    """Repeat the patterns up to the simulator width, which leaves detection unchanged."""
    repeats = -(-FILLS // cells.shape[1])
    return np.tile(cells, (1, repeats))[:, :FILLS]


def cmd_classify(args):
    unit = kl_faults.read_patterns(args.unit)
    rows = kl_cubes.cell_map(unit)
    with open(args.topoff) as stream:
        topoff = json.load(stream)
    seeds = [int(seed, 16) for seed in topoff["seeds"]]
    errors = []

    # Check the model's top-off loads against the GF(2) prediction
    cells = np.zeros((kl_faults.NUM_FLOPS, 0), dtype=np.uint8)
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

    netlist = open_netlist(args, FILLS)
    stuck, stuck_left = load_remaining(args.stuck, netlist)
    transition, transition_left = load_remaining(args.transition, netlist)

    # Grade the top-off patterns on what the random patterns left
    stuck_topoff, transition_topoff = set(), set()
    if seeds:
        stuck_topoff = set(netlist.fault_sim(widen(cells), stuck_left))
        transition_topoff = set(netlist.fault_sim(widen(cells), transition_left, transition=True))
    log(f"top-off patterns detect {len(stuck_topoff)} stuck-at and "
        f"{len(transition_topoff)} transition faults")

    # Classify the missed stuck-at faults from the top-off derivation
    cube_of = {tuple(c["fault"]): c for c in topoff["cubes"]}
    aborted = {tuple(f) for f in topoff["aborted"]}
    undetectable = {tuple(f) for f in topoff["undetectable"]}
    stuck_missed = []
    for fault in stuck_left:
        if fault in stuck_topoff:
            continue
        entry = {"fault": fault, "site": netlist.describe(fault[0])}
        if fault in cube_of:
            cube = cube_of[fault]
            entry.update({"class": "a", "care": cube["care"], "cells": cube["cells"],
                          "group": str(cube["group"]), "seeded": cube["seeded"]})
        elif fault in aborted:
            entry["class"] = "b"
        elif fault in undetectable:
            entry["class"] = "c"
        else:
            entry["class"] = "?"
            errors.append(f"stuck-at fault {fault} has no class")
        stuck_missed.append(entry)

    # Derive launch-on-capture cubes for the missed transition faults
    finder = kl_cubes.CubeFinder(netlist)
    rng = kl_cubes.new_rng(2)
    transition_missed, transition_cubes = [], []
    missed = [f for f in transition_left if f not in transition_topoff]
    log(f"deriving launch-on-capture cubes for {len(missed)} missed transition faults")
    for number, fault in enumerate(missed):
        if number and number % 50 == 0:
            log(f"{number} of {len(missed)} transition faults classified")
        line, kind = fault
        initial = stuck_value(kind)
        entry = {"fault": fault, "site": netlist.describe(line)}
        for system in kl_cubes.transition_cubes(finder, line, initial):
            equations = check_transition(netlist, fault, system, rows, rng)
            if equations is not None:
                entry.update({"class": "a", "care": len(system),
                              "cells": kl_cubes.cube_cells(system)})
                transition_cubes.append({"fault": fault, "equations": equations,
                                         "care": len(system)})
                break
        if "class" not in entry:
            stuck_fault = (line, "sa0" if initial == 0 else "sa1")
            status = False if stuck_fault in undetectable else None
            if status is None:
                status, _ = kl_cubes.exhaustive(netlist, line, initial)
            entry["class"] = "c" if status is False else "b"
        transition_missed.append(entry)

    # Group the transition cubes, which have no seeds of their own
    group_of = {}
    for number, group in enumerate(merge_cubes(transition_cubes)):
        for cube in group["members"]:
            group_of[tuple(cube["fault"])] = f"T{number + 1}"
    for entry in transition_missed:
        if entry["class"] == "a":
            entry.update({"group": group_of[tuple(entry["fault"])], "seeded": False})

    # Miter jobs for the faults called undetectable
    miter_faults, jobs = [], []
    for kind, entries in (("stuck", stuck_missed), ("transition", transition_missed)):
        for entry in entries:
            if entry["class"] == "c":
                line, fault_kind = entry["fault"]
                entry["miter"] = f"{kind}_{len(jobs)}"
                jobs.append({"name": entry["miter"], "check": False,
                             "transition": kind == "transition",
                             "index": len(miter_faults), "initial": stuck_value(fault_kind),
                             "expect": "PASS"})
                miter_faults.append((line, stuck_value(fault_kind)))

    # Check the miter itself on a fault-free copy and on a detected fault
    stuck_detected = next(f for f in fault_list(netlist, ("sa0",)) if f not in set(stuck_left))
    transition_detected = next(f for f in fault_list(netlist, ("str",))
                               if f not in set(transition_left))
    checks = [("check_stuck_fault_free", False, None, "PASS"),
              ("check_stuck_detectable", False, stuck_detected, "FAIL"),
              ("check_transition_fault_free", True, None, "PASS"),
              ("check_transition_detectable", True, transition_detected, "FAIL")]
    for name, is_transition, fault, expect in checks:
        index = None
        if fault is not None:
            index = len(miter_faults)
            miter_faults.append((fault[0], 0))
        jobs.append({"name": name, "check": True, "transition": is_transition, "index": index,
                     "initial": 0, "expect": expect, "site": str(fault)})
    for job in jobs:
        if job["index"] is None:
            job["index"] = len(miter_faults)
    write_miters(args, netlist, miter_faults, jobs)

    with open(args.out, "w") as stream:
        json.dump({"stuck_total": stuck["total"], "stuck_left": len(stuck_left),
                   "stuck_topoff": len(stuck_topoff), "stuck_missed": stuck_missed,
                   "transition_total": transition["total"],
                   "transition_left": len(transition_left),
                   "transition_topoff": len(transition_topoff),
                   "transition_missed": transition_missed, "seeds": len(seeds),
                   "groups": topoff["groups"], "care": topoff["care"],
                   "solve_failures": topoff["solve_failures"],
                   "aborted": len(topoff["aborted"]),
                   "jobs": jobs, "errors": errors}, stream, indent=1)
    log(f"{len(stuck_missed)} stuck-at and {len(transition_missed)} transition faults missed, "
        f"{len(jobs)} miter jobs")


def write_miters(args, netlist, faults, jobs):
    miter_dir = f"{args.out_dir}/miter"
    os.makedirs(miter_dir, exist_ok=True)
    with open(f"{miter_dir}/kl_sample_logic_faulty.v", "w") as stream:
        stream.write(kl_miter.netlist_module(netlist, "kl_sample_logic_faulty", faults, True))
    with open(f"{miter_dir}/kl_grade_cells.v", "w") as stream:
        stream.write(kl_miter.cell_models())
    shared = [os.path.abspath(f) for f in (args.netlist, f"{miter_dir}/kl_grade_cells.v",
                                           f"{miter_dir}/kl_sample_logic_faulty.v")]
    for job in jobs:
        job_dir = f"{miter_dir}/{job['name']}"
        os.makedirs(job_dir, exist_ok=True)
        with open(f"{job_dir}/kl_grade_miter.sv", "w") as stream:
            stream.write(kl_miter.miter_top(netlist, len(faults), job["index"],
                                            job["transition"], job["initial"]))
        with open(f"{job_dir}/kl_grade_miter.sby", "w") as stream:
            files = shared + [os.path.abspath(f"{job_dir}/kl_grade_miter.sv")]
            stream.write(kl_miter.sby_file(files, MITER_TIMEOUT))


CLASSES = {
    "a": "cube found, no top-off seed detects it",
    "b": "no cube within the search limit",
    "c": "undetectable by the Boolean difference",
}


def miter_status(out_dir, name):
    try:
        with open(f"{out_dir}/miter/{name}/proof/status") as stream:
            return stream.read().split()[0]
    except (OSError, IndexError):
        return "MISSING"


def describe_miss(entry, status):
    text = f"class {entry['class']}"
    if entry["class"] == "a":
        if entry["seeded"]:
            seed = "its group has a seed whose fill misses it"
        elif entry["group"].startswith("T"):
            seed = "no top-off seed is spent on transition cubes"
        else:
            seed = f"no seed within the {MAX_SEEDS}"
        text += (f", {entry['care']} care bits on {entry['cells']} cells, "
                 f"cube group {entry['group']}, {seed}")
    elif entry["class"] == "b":
        text += ", no cube within the search limit"
    elif entry["class"] == "c":
        verdict = "proven, left the denominator" if status == "PASS" else \
            "not proven, stays in the denominator"
        text += f", miter {entry['miter']} {status}, {verdict}"
    return text


def cmd_report(args):
    with open(args.classes) as stream:
        data = json.load(stream)
    errors = list(data["errors"])

    # Miter outcomes, checks first
    status = {job["name"]: miter_status(args.out_dir, job["name"]) for job in data["jobs"]}
    for job in data["jobs"]:
        if job["check"]:
            kind = "launch-on-capture" if job["transition"] else "stuck-at"
            outcome = "as expected" if status[job["name"]] == job["expect"] else "WRONG"
            print(f"miter check {job['name']} ({kind}): {status[job['name']]}, "
                  f"expected {job['expect']}, {outcome}")
            if status[job["name"]] != job["expect"]:
                errors.append(f"miter check {job['name']} gave {status[job['name']]}")
    real = [job for job in data["jobs"] if not job["check"]]
    if not real:
        print("no fault was called undetectable, so no miter ran on a real fault")
    for job in real:
        if status[job["name"]] != "PASS":
            errors.append(f"miter {job['name']} {status[job['name']]}, its fault stays "
                          f"in the denominator")

    # Missed faults with their class
    proven = {"stuck": 0, "transition": 0}
    counts = {}
    for kind, key in (("stuck-at", "stuck"), ("transition", "transition")):
        counts[key] = {name: 0 for name in CLASSES}
        for entry in data[f"{key}_missed"]:
            line, fault = entry["fault"]
            result = status.get(entry.get("miter"), "")
            if entry["class"] == "c" and result == "PASS":
                proven[key] += 1
            counts[key][entry["class"]] = counts[key].get(entry["class"], 0) + 1
            print(f"missed {kind} {fault} {entry['site']} (line {line}): "
                  f"{describe_miss(entry, result)}")

    # Figures
    stuck_detected = data["stuck_total"] - data["stuck_left"] + data["stuck_topoff"]
    efficiency = stuck_detected / (data["stuck_total"] - proven["stuck"])
    transition_detected = (data["transition_total"] - data["transition_left"]
                           + data["transition_topoff"])
    coverage = transition_detected / data["transition_total"]
    care = data["care"]
    print(f"stuck-at faults            {data['stuck_total']}")
    print(f"  detected, random         {data['stuck_total'] - data['stuck_left']}")
    print(f"  detected, top-off        {data['stuck_topoff']}")
    print(f"  proven undetectable      {proven['stuck']}")
    print(f"  missed                   {len(data['stuck_missed']) - proven['stuck']}")
    print(f"  fault efficiency         {100 * efficiency:.2f} % (target {STUCK_TARGET} %)")
    print(f"top-off seeds              {data['seeds']} of {MAX_SEEDS}, "
          f"from {data['groups']} cube groups")
    print(f"  cubes, care bits         {len(care)}, min {min(care, default=0)}"
          f" max {max(care, default=0)}")
    print(f"  solve failures           {data['solve_failures']}")
    print(f"  faults without a cube    {data['aborted']}")
    print(f"transition faults (LOC)    {data['transition_total']}")
    print(f"  detected, random         {data['transition_total'] - data['transition_left']}")
    print(f"  detected, top-off        {data['transition_topoff']}")
    print(f"  proven undetectable      {proven['transition']}")
    print(f"  missed                   {len(data['transition_missed']) - proven['transition']}")
    print(f"  coverage                 {100 * coverage:.2f} % (target {TRANSITION_TARGET} %)")
    if proven["transition"]:
        transition_efficiency = transition_detected / (data["transition_total"]
                                                       - proven["transition"])
        print(f"  fault efficiency         {100 * transition_efficiency:.2f} %")
    for key, kind in (("stuck", "stuck-at"), ("transition", "transition")):
        for name, text in CLASSES.items():
            print(f"missed {kind} class {name}: {counts[key][name]:5d}  {text}")
        if counts[key].get("?"):
            print(f"missed {kind} without a class: {counts[key]['?']}")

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

    classify = commands.add_parser("classify")
    classify.add_argument("--stuck", required=True)
    classify.add_argument("--transition", required=True)
    classify.add_argument("--unit", required=True)
    classify.add_argument("--topoff", required=True)
    classify.add_argument("--topoff-patterns", required=True)
    classify.add_argument("--out-dir", required=True)
    classify.add_argument("--out", required=True)

    report = commands.add_parser("report")
    report.add_argument("--classes", required=True)
    report.add_argument("--out-dir", required=True)

    patch = commands.add_parser("patch")
    patch.add_argument("--patterns", required=True)
    patch.add_argument("--pattern-count", type=int, default=8)
    patch.add_argument("--count", type=int, default=200)
    patch.add_argument("--seed", type=int, default=1)
    patch.add_argument("--out-dir", required=True)

    args = parser.parse_args()
    commands = {"simulate": cmd_simulate, "topoff": cmd_topoff, "classify": cmd_classify,
                "report": cmd_report, "patch": cmd_patch}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
