#!/usr/bin/env python3
# ============================================================================
# synth_report.py : summary of one synthesis run's reports
# ============================================================================
"""Print cells, area, macros, flops, slack and worst paths of a synthesis run.

A missing report or figure, every report line of unknown form and a missed
clock in the layout estimate exit with status 1.
"""

import collections
import pathlib
import re
import sys

MACROS = ("fakeregfile_64x64", "fakeregfile_128x64", "fakeram7_256x32")
Path = collections.namedtuple("Path", "start end slack")


class ReportError(Exception):
    pass


def scan(folder, name, patterns):
    """Yield the pattern index, match and error text of every line of a report.

    A line that no pattern takes fails.
    """
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        error = f"{path}:{number}: unparsed line: {line.strip()[:120]}"
        for index, pattern in enumerate(patterns):
            match = re.match(pattern, line)
            if match:
                yield index, match, error
                break
        else:
            raise ReportError(error)


def unit_of(name):
    match = re.match(r"u_top\.([A-Za-z0-9_]+)\.", name)
    if match:
        return match.group(1)
    if "." not in name and "/" not in name and not name.startswith("_"):
        return "port"
    raise ReportError(f"no unit for {name}")


def pin_owner(pin):
    return pin.rsplit("/", 1)[0]


# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
RESULTS = {
    "cells": r"cells (\d+)$",
    "registers": r"registers (\d+)$",
    "area": r"area ([\d.]+)$",
    "worst slack": r"worst slack (-?[\d.]+)$",
    "total negative slack": r"total negative slack (-?[\d.]+)$",
    "cpu": r"cpu ([\d.]+) s$",
    "peak memory": r"peak memory (\d+) MB$",
}


def parse_log(folder):
    path = folder / "synth.log"
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    notes = re.findall(r"^Note: \[FLOW-040\] (\d+) cells, \d+ of them registers, area [\d.]+; "
                       r"the clock of (\d+) ps is (met with|missed by) ([\d.]+) ps",
                       path.read_text(), re.M)
    if len(notes) != 1:
        raise ReportError(f"{path}: expected one result note, found {len(notes)}")
    _, period, verdict, slack = notes[0]
    return int(period), float(slack) * (-1 if verdict == "missed by" else 1)


def parse_results(folder):
    keys = list(RESULTS)
    patterns = list(RESULTS.values()) + [r"# generated-by: ", r"slacks are by ideal clocks "]
    figures = {keys[index]: float(match.group(1))
               for index, match, _ in scan(folder, "results.txt", patterns) if index < len(keys)}
    missing = [key for key in RESULTS if key not in figures]
    if missing:
        raise ReportError(f"{folder / 'results.txt'}: missing {', '.join(missing)}")
    return figures


def parse_cells(folder):
    patterns = [r"\s+(\d+)\s+([\d.]+)\s+(\S+)$", r"\s+Chip area for module '\\?\S+': ([\d.]+)$",
                r"=== \S+ ===$", r"\s+\d+\s+- port(s| bits)$",
                r"\s+of which used for sequential elements: ", r"$"]
    usage, total = {}, None
    for index, match, _ in scan(folder, "cells.txt", patterns):
        if index == 0:
            usage[match.group(3)] = (int(match.group(1)), float(match.group(2)))
        elif index == 1:
            total = float(match.group(1))
    if "cells" not in usage or total is None:
        raise ReportError(f"{folder / 'cells.txt'}: no cell total")
    cell_count = usage.pop("cells")[0]
    unknown = [name for name in usage if name not in MACROS and not name.endswith("_ASAP7_75t_R")]
    if unknown:
        raise ReportError(f"{folder / 'cells.txt'}: cells of no known library: "
                          f"{', '.join(unknown)}")
    return {
        "cells": cell_count,
        "area": total,
        "standard_area": total - sum(usage.get(name, (0, 0.0))[1] for name in MACROS),
        "macros": ", ".join(f"{usage.get(name, (0,))[0]} {name}" for name in MACROS),
        "flops": sum(count for name, (count, _) in usage.items() if name.startswith("DFF")),
    }


def parse_memories(folder):
    patterns = [r"\S+ (\S+): \d+ x \d+ = (\d+) bits, ", r"# generated-by: "]
    memories = [(int(match.group(2)), match.group(1))
                for index, match, _ in scan(folder, "memories.txt", patterns) if index == 0]
    if not memories:
        raise ReportError(f"{folder / 'memories.txt'}: no memory")
    return max(memories)


def parse_checks(folder, name):
    patterns = [r"Endpoint (\S+), slack (-?[\d.]+)$", r"Startpoint (\S+), ",
                r"\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$",
                r"\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ ",
                r"\s+-?[\d.]+\s+-?[\d.]+\s+input delay and latency$",
                r"\s+-?[\d.]+\s+arrival at \S+ ", r"\s+-?[\d.]+\s+required$",
                r"\s+-?[\d.]+\s+slack \((violated|MET|met)\)$", r"$"]
    paths, end = [], None
    for index, match, unparsed in scan(folder, name, patterns):
        if index == 0:
            end = (pin_owner(match.group(1)), float(match.group(2)))
        elif index == 1:
            if end is None:
                raise ReportError(unparsed)
            paths.append(Path(pin_owner(match.group(1)), *end))
            end = None
    if not paths:
        raise ReportError(f"{folder / name}: no timed path")
    return paths


def parse_estimate(folder):
    patterns = [r"Path from (\S+) to (\S+): starts at [\d.]+, arrives at [\d.]+, "
                r"is needed at [\d.]+, slack (-?[\d.]+)$",
                r"Module \S+: period ", r"Figures \(ps, fF\): ",
                r"Times count from the edge at the registers\. ", r"Cells have no names here: ",
                r"\s+arrival\s+load\s+slew\s+pins\s+cell$",
                r"\s+-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+( \(.*\))?$",
                r"Operators that were built whole, ", r"\s+[\d.]+\s+-?[\d.]+\s+-?[\d.]+\s+\d+ bits, ",
                r"# generated-by: ", r"$"]
    paths = [Path(pin_owner(match.group(1)), pin_owner(match.group(2)), float(match.group(3)))
             for index, match, _ in scan(folder, "estimate.txt", patterns) if index == 0]
    if not paths:
        raise ReportError(f"{folder / 'estimate.txt'}: no path")
    return paths


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def print_groups(title, paths):
    print(f"  {title}")
    print(f"    {'from unit':<16} {'to unit':<16} {'paths':>5} {'worst slack':>12}")
    groups = {}
    for path in paths:
        key = (unit_of(path.start), unit_of(path.end))
        count, worst = groups.get(key, (0, path.slack))
        groups[key] = (count + 1, min(worst, path.slack))
    for (start, end), (count, worst) in sorted(groups.items(), key=lambda item: item[1][1]):
        print(f"    {start:<16} {end:<16} {count:>5} {worst:>12.1f}")


def summary(folder):
    netlists = [path for path in folder.glob("dmsn_top_*.v") if path.stat().st_size]
    if len(netlists) != 1:
        raise ReportError(f"{folder}: expected one netlist, found {len(netlists)}")
    period, estimate_slack = parse_log(folder)
    results = parse_results(folder)
    cells = parse_cells(folder)
    estimate = parse_estimate(folder)
    worst = parse_checks(folder, "checks.txt")
    units = parse_checks(folder, "checks_by_unit.txt")
    memory_bits, memory_name = parse_memories(folder)
    if cells["cells"] != results["cells"] or cells["flops"] != results["registers"]:
        raise ReportError(f"{folder}: cell or flop count differs between reports")

    rows = (
        ("cells", f"{cells['cells']:>12,}"),
        ("standard-cell area (um2)", f"{cells['standard_area']:>12,.1f}"),
        ("total area with macros (um2)", f"{cells['area']:>12,.1f}"),
        ("macros", cells["macros"]),
        ("flops", f"{cells['flops']:>12,}"),
        ("largest memory in flops (bits)", f"{memory_bits:>12,} {memory_name}"),
        ("clock period (ps)", f"{period:>12}"),
        ("worst setup slack, layout estimate", f"{estimate_slack:>12.1f}"),
        ("worst setup slack, unbuffered", f"{results['worst slack']:>12.1f}"),
        ("total negative slack, unbuffered", f"{results['total negative slack']:>12.1f}"),
    )
    print(f"Build {folder.name}")
    for label, value in rows:
        print(f"  {label:<34} {value}")
    print_groups("Latest paths of the layout estimate", estimate)
    print_groups("Worst unbuffered endpoints", worst)
    print_groups("Worst unbuffered paths into each unit", units)

    # The summary is printed first so that the failing paths are on record
    if estimate_slack < 0:
        raise ReportError(f"build {folder.name}: clock of {period} ps missed, "
                          f"layout estimate setup slack {estimate_slack:.1f} ps")


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: synth_report.py BUILD_FOLDER..")
    status = 0
    for name in sys.argv[1:]:
        try:
            summary(pathlib.Path(name))
        except ReportError as error:
            sys.stdout.flush()
            print(f"synth_report: {error}", file=sys.stderr)
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
