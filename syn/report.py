#!/usr/bin/env python3
"""Cells per unit and worst slack of a Konya-LBIST synthesis run."""

import argparse
import re
import sys

MACRO_PREFIX = "fakeram"
CROSSINGS = (("tck", "core_clk"), ("core_clk", "tck"))
CROSSING_TOPS = {"kl_top"}
KEYWORDS = {
    "module", "endmodule", "input", "output", "inout", "wire", "reg",
    "assign", "parameter", "localparam", "supply0", "supply1",
}


def log(msg):
    print(f"report.py: {msg}", flush=True)


def strip_name(name):
    return name[1:] if name.startswith("\\") else name


def parse_netlist(path):
    """Return {module: [(cell type, instance name), ...]}."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)

    modules = {}
    for match in re.finditer(r"\bmodule\s+(\S+)\s*\((.*?)\bendmodule\b", text, flags=re.S):
        name = strip_name(match.group(1))
        instances = []
        # Statements end with a semicolon; an instance starts with its type and name
        for statement in match.group(2).split(";"):
            words = statement.split()
            if len(words) < 2 or words[0] in KEYWORDS:
                continue
            head = re.match(r"\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\(",
                            statement, flags=re.S)
            if head:
                instances.append((strip_name(head.group(1)), strip_name(head.group(2))))
        modules[name] = instances
    return modules


def count(module, modules, memo):
    """Return (standard cells, macros) below a module."""
    if module in memo:
        return memo[module]
    cells = 0
    macros = 0
    for cell_type, _ in modules[module]:
        if cell_type in modules:
            sub_cells, sub_macros = count(cell_type, modules, memo)
            cells += sub_cells
            macros += sub_macros
        elif cell_type.startswith(MACRO_PREFIX):
            macros += 1
        else:
            cells += 1
    memo[module] = (cells, macros)
    return memo[module]


def read_slack(path):
    """Return the summary slack by (kind, corner) and the crossing slack by
    (corner, launch clock, capture clock), None where no path was found."""
    slack = {}
    crossing = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) == 3 and words[0].startswith(("worst_", "setup_tns")):
                slack[(words[0], words[1])] = float(words[2])
            elif len(words) == 5 and words[0] == "crossing_slack":
                value = None if words[4] == "none" else float(words[4])
                crossing[(words[1], words[2], words[3])] = value
    return slack, crossing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="hierarchical netlist from Yosys")
    parser.add_argument("--timing", required=True, help="floorplan timing summary")
    parser.add_argument("--top", required=True, help="top module")
    parser.add_argument("--target", type=int, help="cell target of the block, if it has one")
    parser.add_argument("--breakdown", action="store_true",
                        help="hierarchical run, for the split only; the flat run gives the total")
    args = parser.parse_args()

    # Count cells per unit
    log(f"reading {args.netlist}")
    modules = parse_netlist(args.netlist)
    if args.top not in modules:
        log(f"top module {args.top} not found in the netlist")
        return 1
    memo = {}
    rows = []
    glue = 0
    for cell_type, instance in modules[args.top]:
        if cell_type in modules:
            cells, macros = count(cell_type, modules, memo)
            unit = re.sub(r"[$].*", "", cell_type)
            rows.append((instance, unit, cells, macros))
        elif cell_type.startswith(MACRO_PREFIX):
            rows.append((instance, cell_type, 0, 1))
        else:
            glue += 1
    total, total_macros = count(args.top, modules, memo)

    print(f"{'Instance':<20} {'Module':<16} {'Cells':>8} {'Macros':>7}")
    for instance, unit, cells, macros in sorted(rows, key=lambda row: -row[2]):
        print(f"{instance:<20} {unit:<16} {cells:>8} {macros:>7}")
    if glue:
        print(f"{'(top level)':<20} {args.top:<16} {glue:>8} {0:>7}")
    print(f"{'Total':<20} {'':<16} {total:>8} {total_macros:>7}")
    failed = []
    if args.breakdown:
        print(f"Cells without macros, hierarchical: {total} (port buffers included)")
    elif args.target:
        verdict = "within" if total < args.target else "over"
        print(f"Cells without macros: {total}, {verdict} the target of {args.target}")
        if total >= args.target:
            failed.append(f"{total} cells, not under {args.target}")
    else:
        print(f"Cells without macros: {total}")

    # Report the slack
    log(f"reading {args.timing}")
    slack, crossing = read_slack(args.timing)
    key = ("worst_setup_slack", "WC")
    if key not in slack:
        log("no worst setup slack for the WC corner in the timing summary")
        return 1
    for corner in ("WC", "BC"):
        setup = slack.get(("worst_setup_slack", corner))
        hold = slack.get(("worst_hold_slack", corner))
        tns = slack.get(("setup_tns", corner))
        print(f"Corner {corner}: worst setup slack {setup} ps, setup TNS {tns} ps, "
              f"worst hold slack {hold} ps")
        # A missing figure cannot pass
        for kind, value in (("setup", setup), ("hold", hold)):
            if value is None:
                failed.append(f"no worst {kind} slack at {corner}")
            elif value < 0:
                failed.append(f"negative {kind} slack at {corner} ({value:.1f} ps)")
    print(f"Worst setup slack at the slow corner (WC): {slack[key]:.1f} ps")

    # Report the bounded clock crossing
    # Only the LBIST block has both clocks, and there the paths must be timed.
    for corner in ("WC", "BC"):
        for launch, capture in CROSSINGS:
            key = (corner, launch, capture)
            if key not in crossing:
                failed.append(f"no crossing line for {launch} to {capture} at {corner}")
                continue
            value = crossing[key]
            if value is None:
                print(f"Crossing {launch} to {capture} at {corner}: no path")
                if args.top in CROSSING_TOPS:
                    failed.append(f"no bounded {launch} to {capture} path at {corner}")
                continue
            print(f"Crossing {launch} to {capture} at {corner}: worst slack {value:.1f} ps")
            if value < 0:
                failed.append(f"negative {launch} to {capture} crossing slack at {corner} "
                              f"({value:.1f} ps)")

    if failed:
        log("FAILED: " + ", ".join(failed))
        return 1
    log("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
