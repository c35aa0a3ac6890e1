#!/usr/bin/env python3
# ============================================================================
# mutants.py : draws and runs one-line RTL faults
# ============================================================================
"""Draw planted faults into the mutant table, or run the table.

The faults are deliberate test bugs. Each is applied to a copy of the
repository under $BUILD_DIR/mutants (build/mutants by default), never to the
sources.
"""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
FOLLOW = ROOT / "dv" / "mutants_follow.tsv"
PROOFS = ROOT / "formal" / "mutants"
DIGESTS = PROOFS / "digests.tsv"
BUILD = ROOT / os.environ.get("BUILD_DIR", "build")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "occurrence"]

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


def unit_files(unit, root=ROOT):
    """Synthesis source files of one unit, in file-list order."""
    for folder in ("front", "back", "control"):
        listing = root / "rtl" / folder / f"dmsn_{unit}.f"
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


def candidates(unit, since=None, only=None, span=None):
    rows = []
    for path in unit_files(unit):
        name = path.relative_to(ROOT).as_posix()
        if only and name not in only:
            continue
        fresh = added_lines(path, since) if since else None
        copies = {}
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            copies[blanks_collapsed(text)] = copies.get(blanks_collapsed(text), 0) + 1
            if since and fresh is not None and number not in fresh:
                continue
            if span and not span[0] <= number <= span[1]:
                continue
            if "rst_n" in text or SKIP.match(text) or mutate(text) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            rows.append((name, number, kind, text, copies[blanks_collapsed(text)]))
    return rows


def shuffled(items, seed):
    """Order items with shuf, fed a fixed random source."""
    source = BUILD / "mutants" / f"random-{seed}"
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


def append_rows(rows):
    """Add rows at the end of the table, leaving the rows above untouched."""
    with TABLE.open("a", newline="") as handle:
        if handle.tell() == 0:
            handle.write("# Deliberate test bugs: one-line faults planted in copies of the RTL.\n"
                         "# Drawn by scripts/mutants.py; rows are only added, never edited.\n")
            handle.write("\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[field]) for field in FIELDS) + "\n")


def draw(arguments):
    rows = read_table()
    taken = {find(row) for row in rows}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    span = None
    if arguments.lines:
        if not arguments.file or len(arguments.file) != 1:
            raise SystemExit("--lines needs exactly one --file")
        span = tuple(int(number) for number in arguments.lines.split(":"))
    drawn = []
    for spec in arguments.units:
        unit, count, test = spec.split(":")
        pool = [item for item in candidates(unit, arguments.since, arguments.file, span)
                if (item[0], item[1]) not in taken
                and (not arguments.kind or item[2] == arguments.kind)]
        order = shuffled(pool, arguments.seed + next_id)
        wanted = {"control": (int(count) + 1) // 2, "data": int(count) // 2}
        if arguments.kind:
            wanted = {"control": 0, "data": 0, arguments.kind: int(count)}
        for path, number, kind, text, occurrence in order:
            if wanted[kind] == 0:
                continue
            drawn.append({"id": next_id, "unit": unit, "file": path, "line": number,
                          "kind": kind, "old": text.strip(), "new": mutate(text).strip(),
                          "test": test, "occurrence": occurrence})
            next_id += 1
            wanted[kind] -= 1
            taken.add((path, number))
    append_rows(drawn)


def read_follows():
    """Pinned copies of moved rows, by id: file and occurrence in that file."""
    if not FOLLOW.exists():
        return {}
    with FOLLOW.open() as handle:
        return {row["id"]: (row["file"], int(row["occurrence"]))
                for row in csv.DictReader((line for line in handle if not line.startswith("#")),
                                          delimiter="\t")}


def blanks_collapsed(text):
    return " ".join(text.split())


def statements(path, text):
    """Places of text in path as (first line index, line count).

    Blanks are collapsed before the compare, and a statement that the
    formatter wrapped over several lines is matched as the lines joined.
    """
    if not path.exists():
        return []
    wanted = blanks_collapsed(text)
    lines = [blanks_collapsed(line) for line in path.read_text().splitlines()]
    places = []
    for first, line in enumerate(lines):
        if not line or not wanted.startswith(line):
            continue
        joined = line
        for last in range(first, min(first + 8, len(lines))):
            if last > first:
                joined = blanks_collapsed(joined + " " + lines[last])
            if joined == wanted:
                places.append((first, last - first + 1))
                break
            if not wanted.startswith(joined):
                break
    return places


def copies(path, text):
    return [first for first, _ in statements(path, text)]


def locate(row, root=ROOT):
    """File and line index of the row's text, or the reason it cannot be found.

    The row's own file is searched first. A recorded occurrence picks that
    copy of the text, counted from the top of the file, and a row without one
    takes the copy nearest its recorded line. Text that has left its own file
    is followed into the other files of the unit when it stands there once,
    and a pin in the follow table names the copy where it stands more often.
    """
    pin = read_follows().get(row["id"])
    if pin:
        name, occurrence = pin
        places = copies(root / name, row["old"])
        if occurrence > len(places):
            return f"line gone from pinned {name} (copy {occurrence} of {len(places)})"
        return name, places[occurrence - 1]

    places = copies(root / row["file"], row["old"])
    if not places:
        moved = [(path.relative_to(root).as_posix(), place)
                 for path in unit_files(row["unit"], root)
                 for place in copies(path, row["old"])]
        if not moved:
            return "line gone from its unit"
        if len(moved) > 1:
            spread = ", ".join(f"{name}:{place + 1}" for name, place in moved)
            return f"line ambiguous after a move ({spread}), pin it in {FOLLOW.name}"
        return moved[0]
    if row.get("occurrence"):
        occurrence = int(row["occurrence"])
        if occurrence > len(places):
            return f"line gone (copy {occurrence} of {len(places)})"
        return row["file"], places[occurrence - 1]
    recorded = int(row["line"]) - 1
    nearest = sorted(places, key=lambda place: abs(place - recorded))
    if len(nearest) > 1 and abs(nearest[0] - recorded) == abs(nearest[1] - recorded):
        return f"line ambiguous (lines {nearest[0] + 1} and {nearest[1] + 1})"
    return row["file"], nearest[0]


def find(row):
    """File and line number of the row, or the reason it is not there."""
    place = locate(row)
    return place if isinstance(place, str) else (place[0], place[1] + 1)


SOURCE = re.compile(r"[\w.-]*/[\w./-]+\.(?:sv|svh|v)\b")


def proof_file(mutant):
    for suffix in (".eqy", ".sby"):
        path = PROOFS / f"m{mutant}{suffix}"
        if path.exists():
            return path
    return None


def proof_sources(row, found):
    """Repository files that the row's proof reads, or the reason they are unknown.

    The proof reads the mutated copy of the row's file under build, which is
    counted as the source file that the row's line is found in today.
    """
    proof = proof_file(row["id"])
    if proof is None:
        return "no proof file"
    sources = {proof.relative_to(ROOT).as_posix()}
    copy = f"build/mutants-eqy/m{row['id']}/"
    for line in proof.read_text().splitlines():
        if line.lstrip().startswith("#"):
            continue
        for name in SOURCE.findall(line):
            if name.startswith(copy):
                if name[len(copy):] != pathlib.Path(found).name:
                    return f"proof reads a copy of {name[len(copy):]}, the line is in {found}"
                name = found
            sources.add(name)
    return sorted(sources)


def digest(name):
    path = ROOT / name
    return hashlib.sha256(path.read_bytes()).hexdigest() if path.exists() else "missing"


def read_digests():
    recorded = {}
    if DIGESTS.exists():
        for line in DIGESTS.read_text().splitlines():
            if line and not line.startswith("#"):
                mutant, name, value = line.split("\t")
                recorded.setdefault(mutant, {})[name] = value
    return recorded


def stale_proof(row, found):
    """Why a proved row's proof must be rerun, or None when its digest holds."""
    sources = proof_sources(row, found)
    if isinstance(sources, str):
        return sources
    recorded = read_digests().get(row["id"])
    if not recorded:
        return "proof has no digest, rerun formal/mutants/prove.py " + row["id"]
    changed = sorted(name for name in set(sources) | set(recorded)
                     if recorded.get(name) != (digest(name) if name in sources else None))
    if changed:
        return (f"proof out of date ({', '.join(changed)}), "
                f"rerun formal/mutants/prove.py {row['id']}")
    return None


def apply(row, folder):
    shutil.copytree(ROOT, folder, ignore=shutil.ignore_patterns(
        "build", "build-*", "build_*", BUILD.name, ".git", "__pycache__"))
    place = locate(row, folder)
    if isinstance(place, str):
        return place
    name, index = place
    row["found"] = f"{name}:{index + 1}"
    path = folder / name
    span = dict(statements(path, row["old"]))[index]
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index:index + span] = [indent + row["new"] + "\n"]
    path.write_text("".join(lines))
    return None


def run_one(row):
    folder = BUILD / "mutants" / f"m{row['id']}"
    shutil.rmtree(folder, ignore_errors=True)
    problem = apply(row, folder)
    if problem:
        return row, problem

    # The copy's own build folder is named, so that a BUILD_DIR given to the
    # calling make does not move the results away from where they are read
    try:
        outcome = subprocess.run(["make", "--no-print-directory", "BUILD_DIR=build",
                                  f"test-{row['test']}"],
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
            if (not arguments.units or row["unit"] in arguments.units)
            and (not arguments.ids or row["id"] in arguments.ids)]
    if not rows:
        print("no mutants to run", file=sys.stderr)
        return 1

    # Every row's line is found first, proved and waived rows included. A
    # row whose line is gone or ambiguous fails and is not run
    failed = 0
    runnable = []
    for row in rows:
        place = find(row)
        problem = place if isinstance(place, str) else None
        if not problem and row["id"] in arguments.equivalent:
            problem = stale_proof(row, place[0])
        if problem:
            print(f"{row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} FAILED, "
                  f"{problem}: {row['old']}", file=sys.stderr)
            failed += 1
        elif row["id"] in arguments.equivalent:
            print(f"{row['id']:>3} {row['unit']:<10} {place[0]}:{place[1]} "
                  "proved equivalent (formal/mutants/prove.py)")
        else:
            runnable.append(row)

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for row, outcome in pool.map(run_one, runnable):
            waived = outcome == "survived" and row["id"] in arguments.waived
            print(f"{row['id']:>3} {row['unit']:<10} {row.get('found', row['file'])} "
                  f"{outcome}{' (waived)' if waived else ''}")
            if outcome != "killed" and not waived:
                failed += 1
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--seed", type=int, default=20261220)
    drawing.add_argument("--since", help="draw only lines added after this revision")
    drawing.add_argument("--file", action="append", help="draw only from this file")
    drawing.add_argument("--lines", help="FIRST:LAST, draw only from these lines of the one --file")
    drawing.add_argument("--kind", choices=["control", "data"], help="draw only lines of this kind")
    drawing.add_argument("units", nargs="+", help="unit:count:test")
    running = commands.add_parser("run")
    running.add_argument("--jobs", type=int, default=4)
    running.add_argument("--waived", nargs="*", default=[])
    running.add_argument("--equivalent", nargs="*", default=[])
    running.add_argument("--ids", nargs="+", help="run only these rows")
    running.add_argument("units", nargs="*")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
