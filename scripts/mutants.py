#!/usr/bin/env python3
# ============================================================================
# mutants.py : draws and runs one-line RTL faults
# ============================================================================
"""Draw planted faults into the mutant table, or run the table.

The faults are deliberate test bugs. Each is applied to a copy of the
repository under build/mutants, never to the sources.
"""

import argparse
import concurrent.futures
import csv
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" <= ", " < "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|credit|pointer|full|empty|free|pending|busy|"
    r"grant|enable|done|last|first|stall|debt|head|tail|allocate|retire")

SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|"
                  r"parameter|typedef|`|bind|assert|assume|cover|\.|\)|\(|end)")


def unit_files(unit):
    """Synthesis source files of one unit, from its file list."""
    for folder in ("front", "back", "control"):
        listing = ROOT / "rtl" / folder / f"dmsn_{unit}.f"
        if listing.exists():
            return [listing.parent / name.strip() for name in listing.read_text().split()
                    if name.strip().endswith(".sv")]
    raise SystemExit(f"no file list for unit {unit}")


NONBLOCKING = re.compile(r"^\s*[\w\[\]\.\s:'()+*-]+?\s<=\s")


def mutate(text):
    """First operator of the fixed list that applies, or None.

    The arrow of a nonblocking assignment is left alone, so only the
    expression to its right is mutated.
    """
    start = 0
    assignment = NONBLOCKING.match(text)
    if assignment:
        start = assignment.end()
    for old, new in OPERATORS:
        place = text.find(old, start)
        if place >= 0:
            return text[:place] + new + text[place + len(old):]
    return None


HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", re.MULTILINE)


def added_lines(path, since):
    """Line numbers of path that were added or changed after revision since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "cat-file", "-e", f"{since}:{path.relative_to(ROOT)}"],
                                   cwd=ROOT, capture_output=True).returncode != 0:
        return None
    lines = set()
    for match in HUNK.finditer(diff):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def candidates(unit, since=None):
    rows = []
    for path in unit_files(unit):
        fresh = added_lines(path, since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if since and fresh is not None and number not in fresh:
                continue
            if "rst_n" in text or SKIP.match(text) or mutate(text) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            rows.append((path.relative_to(ROOT).as_posix(), number, kind, text))
    return rows


def shuffled(items, seed):
    """Order items with shuf, fed a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + index * 104729) % 251 for index in range(1 << 16)))
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=keys,
                            capture_output=True, text=True, check=True)
    return [items[int(key)] for key in result.stdout.split()]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def write_table(rows):
    header = ("# Deliberate test bugs: one-line faults planted in copies of the RTL.\n"
              "# Drawn by scripts/mutants.py; rows are only added, never edited.\n")
    with TABLE.open("w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(arguments):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for spec in arguments.units:
        unit, count, test = spec.split(":")
        pool = [item for item in candidates(unit, arguments.since)
                if (item[0], item[1]) not in taken]
        order = shuffled(pool, arguments.seed + next_id)
        wanted = {"control": (int(count) + 1) // 2, "data": int(count) // 2}
        for path, number, kind, text in order:
            if wanted[kind] == 0:
                continue
            rows.append({"id": next_id, "unit": unit, "file": path, "line": number,
                         "kind": kind, "old": text.strip(), "new": mutate(text).strip(),
                         "test": test})
            next_id += 1
            wanted[kind] -= 1
            taken.add((path, number))
    write_table(rows)


def apply(row, folder):
    shutil.copytree(ROOT, folder,
                    ignore=shutil.ignore_patterns("build", "build-*", ".git", "__pycache__"))
    path = folder / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1

    # A line moved by edits elsewhere in the file is the nearest line with its
    # text within 40 lines of its old place, or anywhere in the file when it
    # is the only line with that text. Two lines at the same distance are gone
    if index >= len(lines) or lines[index].strip() != row["old"]:
        nearby = sorted((abs(place - index), place)
                        for place in range(max(0, index - 40), min(len(lines), index + 41))
                        if lines[place].strip() == row["old"])
        if nearby and (len(nearby) == 1 or nearby[0][0] != nearby[1][0]):
            index = nearby[0][1]
        else:
            anywhere = [place for place, text in enumerate(lines) if text.strip() == row["old"]]
            if len(anywhere) != 1:
                return False
            index = anywhere[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row):
    folder = ROOT / "build" / "mutants" / f"m{row['id']}"
    shutil.rmtree(folder, ignore_errors=True)
    if not apply(row, folder):
        return row, "line gone"
    try:
        outcome = subprocess.run(["make", "--no-print-directory", f"test-{row['test']}"],
                                 cwd=folder, capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out)"
    results = folder / "build" / "test" / row["test"] / "results.xml"
    if not results.exists():
        return row, "no build"

    # The test target fails on a failed case or on a simulator error such as
    # a failed assertion, and either is a kill
    if outcome.returncode != 0:
        return row, "killed"
    return row, "survived"


def run(arguments):
    rows = [row for row in read_table()
            if not arguments.units or row["unit"] in arguments.units]
    if not rows:
        print("no mutants to run")
        return 1
    equivalent = [row for row in rows if row["id"] in arguments.equivalent]
    rows = [row for row in rows if row["id"] not in arguments.equivalent]
    for row in equivalent:
        print(f"{row['id']:>3} proved equivalent (formal/mutants/prove.py)")
    survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for row, outcome in pool.map(run_one, rows):
            waived = " (waived)" if row["id"] in arguments.waived else ""
            print(f"{row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} "
                  f"{outcome}{waived}")
            if outcome != "killed" and not waived:
                survivors += 1
    print(f"{len(rows) + len(equivalent) - survivors} passed, {survivors} failed")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--seed", type=int, default=20261220)
    drawing.add_argument("--since", help="draw only lines added after this revision")
    drawing.add_argument("units", nargs="+", help="unit:count:test")
    running = commands.add_parser("run")
    running.add_argument("--jobs", type=int, default=4)
    running.add_argument("--waived", nargs="*", default=[])
    running.add_argument("--equivalent", nargs="*", default=[])
    running.add_argument("units", nargs="*")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
