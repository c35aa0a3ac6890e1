#!/usr/bin/env python3
# ============================================================================
# layout_report.py : routed nets, DRC and slack of each laid-out unit
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SIGNOFF_LINES = {
    "cells": re.compile(r"cells (\d+) macros (\d+) area ([\d.]+)$"),
    "nets": re.compile(r"nets routed (\d+) unrouted (\d+)$"),
    "wiring": re.compile(r"wiring faults (\d+)$"),
    "corner": re.compile(r"corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+) "
                         r"recovery (-?[\d.]+|untimed) removal (-?[\d.]+|untimed)$"),
    "ports": re.compile(r"ports (\w+) input hold (-?[\d.]+|untimed) "
                        r"output hold (-?[\d.]+|untimed)$"),
}


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {"corners": {}, "reset": {}, "ports": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line.strip())
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        values = match.groups()
        if key == "cells":
            figures["cells"], figures["macros"] = int(values[0]), int(values[1])
            figures["area"] = float(values[2])
        elif key == "nets":
            figures["routed"], figures["unrouted"] = int(values[0]), int(values[1])
        elif key == "wiring":
            figures["wiring"] = int(values[0])
        elif key == "ports":
            figures["ports"][values[0]] = tuple(None if value == "untimed" else float(value)
                                                for value in values[1:])
        else:
            figures["corners"][values[0]] = (float(values[1]), float(values[2]))
            figures["reset"][values[0]] = tuple(None if value == "untimed" else float(value)
                                                for value in values[3:])
    for key in ("cells", "routed", "wiring"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            raise ReportError(f"{path}: no slack line for corner {corner}")
        if corner not in figures["ports"]:
            raise ReportError(f"{path}: no port line for corner {corner}")
    return figures


def count_drc(path):
    # The router writes one entry per violation, each opened by its type line
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return sum(1 for line in path.read_text().splitlines()
               if line.startswith("violation type"))


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    match = re.fullmatch(r"exit (\d+)", path.read_text().strip())
    if not match:
        raise ReportError(f"{path}: unparsed")
    return int(match.group(1))


def unit_figures(pnr_dir, unit):
    reports = pnr_dir / unit / "reports" / "asap7" / unit / "base"
    figures = read_signoff(reports / "6_signoff.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    figures["equivalence"] = read_equivalence(pnr_dir / unit / "eq" / "exit.txt")
    return figures


def misses(figures):
    found = []
    if figures["unrouted"] or figures["wiring"]:
        found.append("unrouted nets")
    if figures["drc"]:
        found.append("DRC")
    for corner, (setup, hold) in figures["corners"].items():
        if setup < 0:
            found.append(f"setup {corner}")
        if hold < 0:
            found.append(f"hold {corner}")
    for key, checks in (("reset", ("recovery", "removal")),
                        ("ports", ("input hold", "output hold"))):
        for corner, slacks in figures[key].items():
            for check, slack in zip(checks, slacks):
                if slack is None:
                    found.append(f"{check} {corner} untimed")
                elif slack < 0:
                    found.append(f"{check} {corner}")
    if figures["equivalence"]:
        found.append("equivalence")
    return found


def print_pairs(results, key, names):
    # Two slacks a corner, also counted in the setup and hold columns above:
    # recovery and removal of the reset pins, or hold from inputs and to outputs
    header = (f"{'Unit':<10} {'WC ' + names[0]:>12} {'WC ' + names[1]:>11} "
              f"{'BC ' + names[0]:>12} {'BC ' + names[1]:>11}")
    print()
    print(header)
    print("-" * len(header))
    rows = {unit: [figures[key][corner][check] for corner in CORNERS for check in (0, 1)]
            for unit, figures in results.items()}
    timed = [row for row in rows.values() if None not in row]
    if timed:
        rows["all"] = [min(column) for column in zip(*timed)]
    for unit, row in rows.items():
        cells = ["untimed" if slack is None else f"{slack:.1f}" for slack in row]
        print(f"{unit:<10} {cells[0]:>12} {cells[1]:>11} {cells[2]:>12} {cells[3]:>11}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pnr_dir", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (f"{'Unit':<10} {'Cells':>7} {'Macros':>6} {'Area um2':>9} {'Routed':>7} "
              f"{'Open':>4} {'DRC':>4} {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} "
              f"{'BC hold':>8} {'Equiv':>6}")
    print(header)
    print("-" * len(header))

    failed = []
    results = {}
    for unit in args.units:
        try:
            figures = unit_figures(args.pnr_dir, unit)
        except ReportError as error:
            print(f"{unit:<10} {error}")
            failed.append(f"{unit}: report")
            continue
        results[unit] = figures
        slack = [value for corner in CORNERS for value in figures["corners"][corner]]
        verdict = "pass" if figures["equivalence"] == 0 else f"exit {figures['equivalence']}"
        print(f"{unit:<10} {figures['cells']:>7} {figures['macros']:>6} {figures['area']:>9.1f} "
              f"{figures['routed']:>7} {figures['unrouted'] + figures['wiring']:>4} "
              f"{figures['drc']:>4} {slack[0]:>9.1f} {slack[1]:>8.1f} {slack[2]:>9.1f} "
              f"{slack[3]:>8.1f} {verdict:>6}")
        failed += [f"{unit}: {miss}" for miss in misses(figures)]

    if results:
        print("-" * len(header))
        total = {key: sum(f[key] for f in results.values())
                 for key in ("cells", "macros", "area", "routed", "unrouted", "wiring", "drc")}
        worst = [min(f["corners"][corner][side] for f in results.values())
                 for corner in CORNERS for side in (0, 1)]
        passed = sum(1 for f in results.values() if f["equivalence"] == 0)
        print(f"{'all':<10} {total['cells']:>7} {total['macros']:>6} {total['area']:>9.1f} "
              f"{total['routed']:>7} {total['unrouted'] + total['wiring']:>4} {total['drc']:>4} "
              f"{worst[0]:>9.1f} {worst[1]:>8.1f} {worst[2]:>9.1f} {worst[3]:>8.1f} "
              f"{passed:>3}/{len(results)}")
    if results:
        print_pairs(results, "reset", ("recovery", "removal"))
        print_pairs(results, "ports", ("in hold", "out hold"))
    print("Slack in ps; Open counts unrouted nets and wiring faults.")

    if failed:
        print("FAILED: " + ", ".join(failed))
        return 1
    print("PASSED: every unit routed without DRC, slack, port hold and reset timing met at both "
          "corners, equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
