#!/usr/bin/env python3
# ============================================================================
# synth_report.py : summary of one synthesis run's reports
# ============================================================================
"""Print cells, area, macros, flops, slack and worst paths of a synthesis run.

Every line of every report read must parse; a missing report, a missing
figure or a line of unknown form exits with status 1.
"""

import collections
import pathlib
import re
import sys

MACROS = ("fakeregfile_64x64", "fakeram7_256x32")
FLOP_PREFIX = "DFF"


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    return path, path.read_text().splitlines()


def unparsed(path, number, line):
    raise ReportError(f"{path}:{number}: unparsed line: {line.strip()[:120]}")


def unit_of(name):
    match = re.match(r"u_top\.([A-Za-z0-9_]+)\.", name)
    if match:
        return match.group(1)
    if "." not in name and "/" not in name and not name.startswith("_"):
        return "port"
    raise ReportError(f"no unit for {name}")


# ----------------------------------------------------------------------------
# Run log
# ----------------------------------------------------------------------------
ESTIMATE_NOTE = re.compile(
    r"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with|missed by) ([\d.]+) ps")


def parse_log(folder):
    path, lines = read(folder, "synth.log")
    notes = [ESTIMATE_NOTE.match(line) for line in lines]
    notes = [note for note in notes if note]
    if len(notes) != 1:
        raise ReportError(f"{path}: expected one result note, found {len(notes)}")
    note = notes[0]
    slack = float(note.group(6))
    if note.group(5) == "missed by":
        slack = -slack
    return {"period": int(note.group(4)), "estimate_slack": slack,
            "estimate_cells": int(note.group(1))}


# ----------------------------------------------------------------------------
# Results, cell usage
# ----------------------------------------------------------------------------
RESULT_LINES = (
    (re.compile(r"# generated-by: .*"), None),
    (re.compile(r"cells (\d+)$"), "cells"),
    (re.compile(r"registers (\d+)$"), "registers"),
    (re.compile(r"area ([\d.]+)$"), "area"),
    (re.compile(r"worst slack (-?[\d.]+)$"), "worst_slack"),
    (re.compile(r"total negative slack (-?[\d.]+)$"), "total_negative_slack"),
    (re.compile(r"slacks are by ideal clocks .*"), None),
    (re.compile(r"cpu ([\d.]+) s$"), "cpu"),
    (re.compile(r"peak memory (\d+) MB$"), "memory"),
)


def parse_results(folder):
    path, lines = read(folder, "results.txt")
    figures = {}
    for number, line in enumerate(lines, 1):
        for pattern, key in RESULT_LINES:
            match = pattern.match(line)
            if match:
                if key:
                    figures[key] = float(match.group(1))
                break
        else:
            unparsed(path, number, line)
    missing = [key for _, key in RESULT_LINES if key and key not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


CELL_LINE = re.compile(r"\s+(\d+)\s+([\d.]+)\s+(\S+)$")
CELL_OTHER = (
    re.compile(r"=== \S+ ===$"),
    re.compile(r"\s+\d+\s+- port(s| bits)$"),
    re.compile(r"\s+of which used for sequential elements: .*"),
    re.compile(r"$"),
)
CHIP_AREA = re.compile(r"\s+Chip area for module '\\?\S+': ([\d.]+)$")


def parse_cells(folder):
    path, lines = read(folder, "cells.txt")
    usage = {}
    total = None
    for number, line in enumerate(lines, 1):
        match = CELL_LINE.match(line)
        if match:
            usage[match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        match = CHIP_AREA.match(line)
        if match:
            total = float(match.group(1))
            continue
        if not any(pattern.match(line) for pattern in CELL_OTHER):
            unparsed(path, number, line)
    if "cells" not in usage or total is None:
        raise ReportError(f"{path}: no cell total")
    cell_count, _ = usage.pop("cells")
    macro_area = sum(usage.get(name, (0, 0.0))[1] for name in MACROS)
    unknown = [name for name in usage
               if name not in MACROS and not name.endswith("_ASAP7_75t_R")]
    if unknown:
        raise ReportError(f"{path}: cells of no known library: {', '.join(unknown)}")
    return {
        "cells": cell_count,
        "area": total,
        "standard_area": total - macro_area,
        "macros": {name: usage.get(name, (0, 0.0))[0] for name in MACROS},
        "flops": sum(count for name, (count, _) in usage.items()
                     if name.startswith(FLOP_PREFIX)),
    }


MEMORY_LINE = re.compile(r"\S+ (\S+): \d+ x \d+ = (\d+) bits, .*")


def parse_memories(folder):
    path, lines = read(folder, "memories.txt")
    memories = []
    for number, line in enumerate(lines, 1):
        match = MEMORY_LINE.match(line)
        if match:
            memories.append((int(match.group(2)), match.group(1)))
        elif not line.startswith("# generated-by: "):
            unparsed(path, number, line)
    if not memories:
        raise ReportError(f"{path}: no memory")
    return max(memories)


# ----------------------------------------------------------------------------
# Paths
# ----------------------------------------------------------------------------
Path = collections.namedtuple("Path", "start end slack")

CHECK_OTHER = (
    re.compile(r"\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$"),
    re.compile(r"\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ .*"),
    re.compile(r"\s+-?[\d.]+\s+arrival at \S+ .*"),
    re.compile(r"\s+-?[\d.]+\s+required$"),
    re.compile(r"\s+-?[\d.]+\s+slack \((violated|MET|met)\)$"),
    re.compile(r"$"),
)
ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?[\d.]+)$")
STARTPOINT = re.compile(r"Startpoint (\S+), .*")


def pin_owner(pin):
    return pin.rsplit("/", 1)[0] if "/" in pin else pin


def parse_checks(folder, name):
    path, lines = read(folder, name)
    paths = []
    end = None
    for number, line in enumerate(lines, 1):
        match = ENDPOINT.match(line)
        if match:
            end = (pin_owner(match.group(1)), float(match.group(2)))
            continue
        match = STARTPOINT.match(line)
        if match:
            if end is None:
                unparsed(path, number, line)
            paths.append(Path(pin_owner(match.group(1)), end[0], end[1]))
            end = None
            continue
        if not any(pattern.match(line) for pattern in CHECK_OTHER):
            unparsed(path, number, line)
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return paths


ESTIMATE_PATH = re.compile(
    r"Path from (\S+) to (\S+): starts at [\d.]+, arrives at [\d.]+, "
    r"is needed at [\d.]+, slack (-?[\d.]+)$")
ESTIMATE_OTHER = (
    re.compile(r"Module \S+: period .*"),
    re.compile(r"Figures \(ps, fF\): .*"),
    re.compile(r"Times count from the edge at the registers\. .*"),
    re.compile(r"Cells have no names here: .*"),
    re.compile(r"\s+arrival\s+load\s+slew\s+pins\s+cell$"),
    re.compile(r"\s+-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+( \(.*\))?$"),
    re.compile(r"Operators that were built whole, .*"),
    re.compile(r"\s+[\d.]+\s+-?[\d.]+\s+-?[\d.]+\s+\d+ bits, .*"),
    re.compile(r"# generated-by: .*"),
    re.compile(r"$"),
)


def parse_estimate(folder):
    path, lines = read(folder, "estimate.txt")
    paths = []
    for number, line in enumerate(lines, 1):
        match = ESTIMATE_PATH.match(line)
        if match:
            paths.append(Path(pin_owner(match.group(1)), pin_owner(match.group(2)),
                              float(match.group(3))))
        elif not any(pattern.match(line) for pattern in ESTIMATE_OTHER):
            unparsed(path, number, line)
    if not paths:
        raise ReportError(f"{path}: no path")
    return paths


def by_unit(paths):
    groups = {}
    for path in paths:
        key = (unit_of(path.start), unit_of(path.end))
        count, worst = groups.get(key, (0, None))
        groups[key] = (count + 1, path.slack if worst is None else min(worst, path.slack))
    return sorted(groups.items(), key=lambda item: item[1][1])


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def print_groups(title, paths, limit=None):
    print(f"  {title}")
    print(f"    {'from unit':<16} {'to unit':<16} {'paths':>5} {'worst slack':>12}")
    for (start, end), (count, worst) in by_unit(paths)[:limit]:
        print(f"    {start:<16} {end:<16} {count:>5} {worst:>12.1f}")


def summary(folder):
    netlists = [path for path in folder.glob("dmsn_top_*.v") if path.stat().st_size]
    if len(netlists) != 1:
        raise ReportError(f"{folder}: expected one netlist, found {len(netlists)}")
    log = parse_log(folder)
    results = parse_results(folder)
    cells = parse_cells(folder)
    estimate = parse_estimate(folder)
    worst = parse_checks(folder, "checks.txt")
    units = parse_checks(folder, "checks_by_unit.txt")
    memory_bits, memory_name = parse_memories(folder)

    if cells["cells"] != results["cells"] or cells["flops"] != results["registers"]:
        raise ReportError(f"{folder}: cell or flop count differs between reports")

    macros = ", ".join(f"{count} {name}" for name, count in cells["macros"].items())
    print(f"Build {folder.name}")
    print(f"  {'cells':<34} {cells['cells']:>12,}")
    print(f"  {'standard-cell area (um2)':<34} {cells['standard_area']:>12,.1f}")
    print(f"  {'total area with macros (um2)':<34} {cells['area']:>12,.1f}")
    print(f"  {'macros':<34} {macros}")
    print(f"  {'flops':<34} {cells['flops']:>12,}")
    print(f"  {'largest memory in flops (bits)':<34} {memory_bits:>12,} {memory_name}")
    print(f"  {'clock period (ps)':<34} {log['period']:>12}")
    print(f"  {'worst setup slack, layout estimate':<34} {log['estimate_slack']:>12.1f}")
    print(f"  {'worst setup slack, unbuffered':<34} {results['worst_slack']:>12.1f}")
    print(f"  {'total negative slack, unbuffered':<34} "
          f"{results['total_negative_slack']:>12.1f}")
    print_groups("Latest paths of the layout estimate", estimate)
    print_groups("Worst unbuffered endpoints", worst)
    print_groups("Worst unbuffered paths into each unit", units)
    return log["estimate_slack"]


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: synth_report.py BUILD_FOLDER..")
    status = 0
    for name in sys.argv[1:]:
        try:
            summary(pathlib.Path(name))
        except ReportError as error:
            print(f"synth_report: {error}", file=sys.stderr)
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
