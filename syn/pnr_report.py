#!/usr/bin/env python3
"""Sign-off figures of a Konya-LBIST layout run."""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
CLOCKS = ("core_clk", "tck")
MODES = ("functional", "scan")
CROSSINGS = (("tck", "core_clk"), ("core_clk", "tck"))
# Core reset check of the seed, golden and mask macros of the LBIST block
RESET_TOP = "kl_top"
RESET_MACROS = 3
RESET_CHECKS = (("setup", "WC"), ("hold", "BC"))


def log(msg):
    print(f"pnr_report.py: {msg}", flush=True)


def read_timing(path):
    """Parse the summary lines written by syn/pnr_timing.tcl."""
    figures = {"slack": {}, "gate": {}, "clocks": [], "crossing": {}, "reset": {}}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            words = line.split()
            if not words:
                continue
            # The summary ends where the path reports begin
            if words[0] in ("Startpoint:", "No"):
                break
            if words[0] == "slack" and len(words) == 6:
                value = None if words[5] == "none" else float(words[5])
                figures["slack"][(words[1], words[2], words[3], words[4])] = value
            elif words[0] == "crossing_slack" and len(words) == 6:
                value = None if words[5] == "none" else float(words[5])
                figures["crossing"][(words[1], words[2], words[3], words[4])] = value
            elif words[0] == "reset_macro_slack" and len(words) == 4:
                value = None if words[3] == "none" else float(words[3])
                figures["reset"][(words[1], words[2])] = value
            elif words[0] == "gate_enable_slack" and len(words) == 5:
                figures["gate"][(words[1], words[2], words[3])] = float(words[4])
            elif words[0] == "clock_port" and len(words) == 2 and words[1] in CLOCKS:
                figures["clocks"].append(words[1])
            elif words[0] in ("parasitics",) and len(words) == 2:
                figures[words[0]] = words[1]
            elif words[0] in ("clock_gates", "instances", "unrouted_nets", "reset_sync_flops",
                              "reset_macros", "reset_macro_pins") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] in ("design_area", "utilization") and len(words) == 2:
                figures[words[0]] = float(words[1])
            else:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
    return figures


def count_drc(path):
    """Count the violations in the detailed router's DRC report."""
    count = 0
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if re.match(r"\s*violation type:", line):
                count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--top", required=True, help="top module")
    args = parser.parse_args()

    # Check that every input exists
    timing_path = os.path.join(args.reports, "kl_pnr_timing.rpt")
    drc_path = os.path.join(args.reports, "5_route_drc.rpt")
    final_odb = os.path.join(args.results, "6_final.odb")
    missing = [p for p in (timing_path, drc_path, final_odb) if not os.path.exists(p)]
    if missing:
        for path in missing:
            log(f"missing {os.path.basename(path)}")
        return 1

    try:
        figures = read_timing(timing_path)
    except ValueError as error:
        log(str(error))
        return 1
    required = ["parasitics", "instances", "design_area", "utilization", "unrouted_nets",
                "clock_gates", "reset_sync_flops", "reset_macros", "reset_macro_pins"]
    absent = [name for name in required if name not in figures]
    for mode in MODES:
        for corner in CORNERS:
            for clock in CLOCKS:
                for kind in ("setup", "hold"):
                    if (mode, kind, corner, clock) not in figures["slack"]:
                        absent.append(f"{mode} {kind} slack {corner} {clock}")
            for launch, capture in CROSSINGS:
                if (mode, corner, launch, capture) not in figures["crossing"]:
                    absent.append(f"{mode} crossing slack {corner} {launch} to {capture}")
    for kind, corner in RESET_CHECKS:
        if (kind, corner) not in figures["reset"]:
            absent.append(f"reset macro {kind} slack {corner}")
    if not figures["clocks"]:
        absent.append("clock ports")
    if absent:
        log("timing summary lacks: " + ", ".join(absent))
        return 1
    print("Clocks of the block: " + ", ".join(figures["clocks"]))
    drc = count_drc(drc_path)

    # Print the figures
    print(f"Cells (without fill and tap cells): {figures['instances']}")
    print(f"Standard-cell and macro area: {figures['design_area']:.0f} um^2")
    print(f"Utilization: {figures['utilization']:.1f} %")
    print(f"Parasitics: {figures['parasitics']}")
    print(f"{'Mode':<11} {'Check':<8} {'Corner':<7} {'Clock':<9} {'Worst slack (ps)':>17}")
    failed = []
    for mode in MODES:
        for kind in ("setup", "hold"):
            for corner in CORNERS:
                for clock in CLOCKS:
                    value = figures["slack"][(mode, kind, corner, clock)]
                    shown = "no path" if value is None else f"{value:.1f}"
                    print(f"{mode:<11} {kind:<8} {corner:<7} {clock:<9} {shown:>17}")
                    if value is not None and value < 0:
                        failed.append(f"{mode} {kind} {corner} {clock}")

    # Print the bounded clock crossing, which must be timed where both clocks exist
    crossing = all(clock in figures["clocks"] for clock in CLOCKS)
    print(f"{'Mode':<11} {'Corner':<7} {'Crossing':<20} {'Worst slack (ps)':>17}")
    for mode in MODES:
        for corner in CORNERS:
            for launch, capture in CROSSINGS:
                value = figures["crossing"][(mode, corner, launch, capture)]
                shown = "no path" if value is None else f"{value:.1f}"
                print(f"{mode:<11} {corner:<7} {launch + ' to ' + capture:<20} {shown:>17}")
                if value is None and crossing:
                    failed.append(f"no {mode} {launch} to {capture} crossing path at {corner}")
                elif value is not None and value < 0:
                    failed.append(f"{mode} {launch} to {capture} crossing {corner}")

    # Print the core reset into the table macros
    if args.top == RESET_TOP:
        print(f"Core reset into the table macros: {figures['reset_sync_flops']} synchronizer "
              f"flops, {figures['reset_macros']} macros, {figures['reset_macro_pins']} pins")
        if not figures["reset_sync_flops"]:
            failed.append("no core reset synchronizer flop found")
        if figures["reset_macros"] != RESET_MACROS:
            failed.append(f"{figures['reset_macros']} table macros found, not {RESET_MACROS}")
        for kind, corner in RESET_CHECKS:
            value = figures["reset"][(kind, corner)]
            if value is None:
                print(f"Core reset into the macros, {kind} slack at {corner}: no path")
                failed.append(f"no core reset {kind} path into the macros at {corner}")
                continue
            print(f"Core reset into the macros, {kind} slack at {corner}: {value:.1f} ps")
            if value < 0:
                failed.append(f"core reset into the macros {kind} {corner}")
    else:
        print(f"Core reset into the table macros: not applicable to {args.top}")

    print(f"Clock gates: {figures['clock_gates']}")
    for (mode, kind, corner), value in sorted(figures["gate"].items()):
        check = "setup" if kind == "max" else "hold"
        print(f"Clock-gate enable {check} slack at {corner}, {mode} mode: {value:.1f} ps")
        if value < 0:
            failed.append(f"{mode} clock-gate enable {check} {corner}")
    if figures["clock_gates"] and not figures["gate"]:
        failed.append("no clock-gate enable path was timed")
    print(f"Router DRC violations: {drc}")
    print(f"Unrouted nets: {figures['unrouted_nets']}")
    if drc:
        failed.append("router DRC violations")
    if figures["unrouted_nets"]:
        failed.append("unrouted nets")
    # Every clock of the block must have timed setup and hold paths
    for clock in figures["clocks"]:
        for kind in ("setup", "hold"):
            if figures["slack"][("functional", kind, "WC", clock)] is None:
                failed.append(f"no {clock} {kind} path timed")
    for clock in set(CLOCKS) - set(figures["clocks"]):
        if any(value is not None for (_, _, _, name), value in figures["slack"].items() if name == clock):
            failed.append(f"{clock} has timed paths in a block without that clock")

    if failed:
        log("FAILED: " + ", ".join(failed))
        return 1
    log("passed: every net routed, no router DRC violation, no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
