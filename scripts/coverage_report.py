#!/usr/bin/env python3
"""Coverage report of one block's regression: RTL lines and branches per unit, and the test plan's cover points."""

import argparse
import collections
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DATA = os.path.join(ROOT, "build", "coverage")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
KNOWN = os.path.join(CASES, "known_failures.list")
GOAL = 90.0

# Runs, lists and units of each block; packages and the wiring top level may
# hold no points, and they still count in the total
BLOCKS = {
    "lbist": {
        "title": "LBIST block",
        "runs": "runs.txt",
        "exclusions": "coverage_exclusions.list",
        "cover_points": "cover_points.list",
        "cover_file": "dv/tb/kl_cover.sv",
        "merged": "merged.dat",
        "annotated": "annotated",
        "uncovered": "uncovered.txt",
        "units": {
            "kl_regs": ["kl_regs", "kl_regs_apb", "kl_arbiter", "kl_regs_file", "kl_cmd_cdc", "kl_tdr"],
            "kl_part": ["kl_part"],
            "kl_seq": ["kl_seq"],
            "kl_prpg": ["kl_prpg"],
            "kl_xmask": ["kl_xmask"],
            "kl_sig": ["kl_sig"],
            "kl_diag": ["kl_diag"],
            "kl_input_stage": ["kl_input_stage"],
            "shared wrappers": ["kl_sync", "kl_rst_sync", "kl_clock_gate", "kl_ram_sp", "kl_tbl_seq"],
        },
        "optional": {"packages": ["kl_pkg", "kl_tables_pkg", "kl_regs_pkg"], "kl_top": ["kl_top"]},
    },
    "mbist": {
        "title": "memory BIST block",
        "runs": "runs_mbist.txt",
        "exclusions": "mbist_coverage_exclusions.list",
        "cover_points": "mbist_cover_points.list",
        "cover_file": "dv/mbist/tb/kl_mbist_cover.sv",
        "merged": "merged_mbist.dat",
        "annotated": "annotated_mbist",
        "uncovered": "uncovered_mbist.txt",
        "units": {
            "kl_mbist_regs": ["kl_mbist_regs"],
            "kl_mbist_ctrl": ["kl_mbist_ctrl"],
            "kl_mbist_march": ["kl_mbist_march"],
            "kl_mbist_bira": ["kl_mbist_bira", "kl_mbist_bira_sub"],
            "kl_mbist_collar": ["kl_mbist_collar", "kl_mbist_extract"],
            "shared wrappers": ["kl_sync", "kl_rst_sync", "kl_clock_gate", "kl_ram_sp"],
        },
        "optional": {"packages": ["kl_mbist_pkg"], "kl_mbist_top": ["kl_mbist_top"]},
    },
    "ssn": {
        "title": "streaming-scan network",
        "runs": "runs_ssn.txt",
        "exclusions": "ssn_coverage_exclusions.list",
        "cover_points": "ssn_cover_points.list",
        "cover_file": "dv/ssn/tb/kl_ssn_cover.sv",
        "merged": "merged_ssn.dat",
        "annotated": "annotated_ssn",
        "uncovered": "uncovered_ssn.txt",
        "units": {
            "kl_ssn_host": ["kl_ssn_host", "kl_ssn_host_src"],
            "kl_ssn_node": ["kl_ssn_node"],
            "kl_ssn_tdr": ["kl_ssn_tdr"],
            "shared wrappers": ["kl_sync", "kl_rst_sync"],
        },
        "optional": {"kl_ssn_top": ["kl_ssn_top"], "kl_ssn_pkg": ["kl_ssn_pkg"]},
    },
}


def log(msg):
    print(f"coverage: {msg}", flush=True)


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        return [line.rstrip("\n") for line in handle]


def entries(path):
    return [line.split("#", 1)[0].strip() for line in read_lines(path)
            if line.split("#", 1)[0].strip()]


def parse_data(path):
    """Return the points of a coverage file as (fields, count) pairs."""
    points = []
    errors = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(read_lines(path), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = pattern.match(line)
        if not match:
            errors.append(f"{os.path.basename(path)}:{number}: {line[:80]}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "t" not in fields or "f" not in fields:
            errors.append(f"{os.path.basename(path)}:{number}: point without type or file")
            continue
        points.append((fields, int(match.group(2))))
    return points, errors


def unit_of(block, module):
    # Verilator names a parameterized copy of a module <module>__<parameters>
    module = module.split("__", 1)[0]
    for unit, modules in list(block["units"].items()) + list(block["optional"].items()):
        if module in modules:
            return unit
    return None


def read_exclusions(path, failures):
    rules = []
    if not os.path.exists(path):
        failures.append(f"{os.path.relpath(path, ROOT)} is missing")
        return rules
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 4 or not all(parts) or parts[1] not in ("line", "branch", "any"):
            failures.append(f"exclusion line {number} is not 'file | line, branch or any | source text | reason'")
            continue
        rules.append({"file": parts[0], "kind": parts[1], "text": parts[2], "reason": parts[3],
                      "number": number, "used": 0})
    return rules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="lbist",
                        help="block to report on, lbist by default")
    parser.add_argument("--partial", action="store_true",
                        help="report on a partial regression, for development only")
    parser.add_argument("--data", default=DATA,
                        help="folder of the run list and the data files, build/coverage by default")
    args = parser.parse_args()
    data = os.path.abspath(args.data)
    shown = os.path.relpath(data, ROOT)
    block = BLOCKS[args.block]
    units = block["units"]
    cover_file = block["cover_file"]
    cover_points = os.path.join(CASES, block["cover_points"])
    failures = []
    log(block["title"])

    # Data files of every run the regression listed
    runs_path = os.path.join(data, block["runs"])
    if not os.path.exists(runs_path):
        log(f"no {shown}/{block['runs']}, run make test first")
        return 1
    header = read_lines(runs_path)[0] if read_lines(runs_path) else ""
    if "full" not in header and not args.partial:
        log("the last regression ran only part of the tests, so no figure is given")
        return 1
    known = {entry.split()[0] for entry in entries(KNOWN)} if os.path.exists(KNOWN) else set()
    runs = entries(runs_path)
    files = []
    for name in runs:
        path = os.path.join(data, f"{name}.dat")
        if os.path.exists(path):
            files.append(path)
        elif name in known:
            log(f"no data from {name}, a known failure that stops early")
        else:
            failures.append(f"no coverage data from {name}")
    if not files:
        log("no coverage data file")
        return 1
    log(f"merging {len(files)} data files")

    # Merge and annotate with verilator_coverage
    merged = os.path.join(data, block["merged"])
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        log(f"verilator_coverage --write failed: {result.stderr.strip()}")
        return 1
    annotated = os.path.join(data, block["annotated"])
    result = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                             merged], capture_output=True, text=True)
    if result.returncode != 0:
        log(f"verilator_coverage --annotate failed: {result.stderr.strip()}")
        return 1

    points, errors = parse_data(merged)
    for error in errors:
        failures.append(f"unparsed line {error}")

    # Fold the instances of each code point together
    code = collections.defaultdict(int)
    modules = {}
    covers = collections.defaultdict(int)
    rtl_covers = collections.defaultdict(int)
    for fields, count in points:
        path = fields["f"].removeprefix("./")
        kind = fields["t"]
        if kind in ("line", "branch") and path.startswith("rtl/"):
            key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            code[key] += count
            modules[key] = fields.get("page", "").split("/", 1)[-1]
        elif kind == "covergroup" and path == cover_file:
            covers[fields["h"]] += count
        elif kind == "user" and path.startswith("rtl/"):
            # The network bench holds LBIST instances, whose properties belong to another block
            module = fields.get("page", "").split("/", 1)[-1]
            if unit_of(block, module) is not None:
                rtl_covers[f"{module}.{fields.get('o', '')}"] += count

    # Apply the exclusions by source text
    # A rule may give the lines that follow too, joined by " / ", to single
    # out one of several equal lines.
    rules = read_exclusions(os.path.join(CASES, block["exclusions"]), failures)
    sources = {}
    excluded = set()

    def source_matches(path, line, text):
        lines = sources[path]
        if line <= len(lines) and lines[line - 1].strip() == text:
            return True
        parts = text.split(" / ")
        if len(parts) < 2 or line - 1 + len(parts) > len(lines):
            return False
        return all(lines[line - 1 + offset].strip() == part for offset, part in enumerate(parts))

    for key in code:
        path, line = key[0], key[1]
        if path not in sources:
            full = os.path.join(ROOT, path)
            sources[path] = read_lines(full) if os.path.exists(full) else []
        for rule in rules:
            if rule["file"] == path and rule["kind"] in (key[3], "any") and \
                    source_matches(path, line, rule["text"]):
                rule["used"] += 1
                excluded.add(key)
    for rule in rules:
        if rule["used"] == 0:
            failures.append(f"exclusion line {rule['number']} matches no point: {rule['text']}")

    # Figures per unit and for rtl/ as a whole
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    unplaced = set()
    for key, count in code.items():
        unit = unit_of(block, modules[key])
        if unit is None:
            unplaced.add(modules[key])
            unit = modules[key].split("__", 1)[0]
        for name in (unit, "rtl/ total"):
            if key in excluded:
                table[name]["excluded"] += 1
                continue
            table[name][key[3]][1] += 1
            if count > 0:
                table[name][key[3]][0] += 1
    for module in sorted(unplaced):
        failures.append(f"module {module} belongs to no unit of the report")
    for unit in units:
        if unit not in table:
            failures.append(f"no line or branch point of unit {unit}")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    print(f"{'Unit':18s} {'Lines':>17s} {'Branches':>17s} {'Excluded':>9s}")
    for unit in list(units) + [u for u in table if u not in units and u != "rtl/ total"] + ["rtl/ total"]:
        if unit not in table:
            continue
        row = table[unit]
        print(f"{unit:18s} {row['line'][0]:5d}/{row['line'][1]:5d} {percent(row['line']):5.1f}% "
              f"{row['branch'][0]:5d}/{row['branch'][1]:5d} {percent(row['branch']):5.1f}% "
              f"{row['excluded']:9d}")
    total = table["rtl/ total"]
    for kind in ("line", "branch"):
        if percent(total[kind]) < GOAL:
            failures.append(f"rtl/ {kind} coverage {percent(total[kind]):.1f}% is under {GOAL:.0f}%")

    # Cover points of the test plan
    # A point given as "name | reason" cannot occur in the reference
    # configuration: it is waived with that reason and must stay unhit.
    expected = []
    waived = {}
    if not os.path.exists(cover_points):
        failures.append(f"{os.path.relpath(cover_points, ROOT)} is missing")
    else:
        for entry in entries(cover_points):
            name, bar, reason = (part.strip() for part in entry.partition("|"))
            if bar and not reason:
                failures.append(f"cover point {name} is waived without a reason")
            elif bar:
                waived[name] = reason
            expected.append(name)
    # A point named <module>.<property> is one of the RTL cover properties, for
    # an event that can only be seen inside the design. It stands for that
    # property, counted over every copy of its module
    rtl_points = collections.defaultdict(int)
    for name, count in rtl_covers.items():
        rtl_points[f"{name.split('.', 1)[0].split('__', 1)[0]}.{name.split('.', 1)[1]}"] += count
    hit = 0
    for name in expected:
        count = covers.get(name, rtl_points.get(name))
        if count is None:
            failures.append(f"cover point {name} has no data")
        elif name in waived:
            if count != 0:
                failures.append(f"waived cover point {name} was hit, so its reason does not hold")
        elif count == 0:
            failures.append(f"cover point {name} not hit")
        else:
            hit += 1
    for name in sorted(set(covers) - set(expected)):
        failures.append(f"cover point {name} is not in {os.path.relpath(cover_points, ROOT)}")
    log(f"{hit} of {len(expected) - len(waived)} test plan cover points hit"
        + (f", {len(waived)} waived" if waived else ""))
    for name, reason in waived.items():
        log(f"waived {name}: {reason}")
    missed = sorted(name for name, count in rtl_covers.items() if count == 0)
    log(f"{len(rtl_covers) - len(missed)} of {len(rtl_covers)} RTL cover properties hit"
        + (f", not hit: {', '.join(missed)}" if missed else ""))

    uncovered = sorted(key for key, count in code.items() if count == 0 and key not in excluded)
    with open(os.path.join(data, block["uncovered"]), "w", encoding="utf-8") as handle:
        for path, line, column, kind, comment in uncovered:
            text = sources[path][line - 1].strip() if line <= len(sources[path]) else ""
            handle.write(f"{path}:{line}:{column} {kind} {comment}: {text}\n")
    log(f"{len(uncovered)} points not hit, listed in {shown}/{block['uncovered']}; "
        f"annotated sources in {shown}/{block['annotated']}")

    for failure in failures:
        log(f"FAIL: {failure}")
    log("passed" if not failures else f"failed, {len(failures)} problems")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
