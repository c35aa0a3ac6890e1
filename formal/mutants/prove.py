#!/usr/bin/env python3
# ============================================================================
# prove.py : equivalence proofs of surviving mutants
# ============================================================================
"""Prove mutants equivalent to the original RTL with eqy or SymbiYosys.

Each mutant is applied to a copy of its file under build/mutants-eqy/mN,
which the gate side of formal/mutants/mN.eqy, or the job formal/mutants/mN.sby,
reads. With BUILD_DIR set, the copy and the job go under that folder instead.
The sources are left untouched.
"""

import argparse
import fcntl
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))

import mutants  # noqa: E402

HEADER = """\
# Digests of the sources read by the proof of each proved mutant: the proof
# file and every file that it names, with a mutated copy counted as the source
# file of the row's line. Written by formal/mutants/prove.py when a proof
# passes, and checked by scripts/mutants.py for the rows counted as proved.
# id\tfile\tsha256
"""


def mutated_copy(row, place):
    name, index = place
    source = ROOT / name
    span = dict(mutants.statements(source, row["old"]))[index]
    lines = source.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index:index + span] = [indent + row["new"] + "\n"]
    folder = mutants.BUILD / "mutants-eqy" / f"m{row['id']}"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / source.name).write_text("".join(lines))
    return folder


def prove(row, jobs):
    """Run the row's eqy job, or its SymbiYosys job for a changed reset value."""
    base = ROOT / "formal" / "mutants" / f"m{row['id']}"
    if base.with_suffix(".eqy").exists():
        tool, config = "eqy", base.with_suffix(".eqy")
        options = ["-j", str(jobs)]
    elif base.with_suffix(".sby").exists():
        tool, config = "sby", base.with_suffix(".sby")
        options = []
    else:
        return "no proof file"

    # A moved line is found as the mutant run finds it
    place = mutants.locate(row)
    if isinstance(place, str):
        return f"not proved, {place}"
    sources = mutants.proof_sources(row, place[0])
    if isinstance(sources, str):
        return f"not proved, {sources}"
    before = {name: mutants.digest(name) for name in sources}
    folder = mutated_copy(row, place)

    # The jobs name the copy under build, so they are moved with BUILD_DIR
    moved = mutants.BUILD.relative_to(ROOT).as_posix()
    if moved != "build":
        text = config.read_text().replace("build/mutants-eqy/", f"{moved}/mutants-eqy/")
        config = folder / config.name
        config.write_text(text)
    result = subprocess.run([tool, "-f", *options, "-d", str(folder / "work"), str(config)],
                            cwd=ROOT, capture_output=True, text=True)
    log = folder / f"{tool}.log"
    log.write_text(result.stdout + result.stderr)
    if result.returncode != 0 or not (folder / "work" / "PASS").exists():
        return f"not proved (see {log.relative_to(ROOT)})"

    # A source edited while the proof ran leaves the old digest in place
    if any(mutants.digest(name) != value for name, value in before.items()):
        return "equivalent, but the sources changed during the proof, so no digest"
    record_digest(row["id"], before)
    return "equivalent"


def record_digest(mutant, sources):
    """Replace the row's lines of the digest table, under a lock."""
    lock_path = mutants.BUILD / "mutants-eqy" / "digests.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with lock_path.open("w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        recorded = mutants.read_digests()
        recorded[mutant] = sources
        lines = [f"{number}\t{name}\t{value}\n"
                 for number in sorted(recorded, key=int)
                 for name, value in sorted(recorded[number].items())]
        mutants.DIGESTS.write_text(HEADER + "".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("ids", nargs="+")
    arguments = parser.parse_args()
    rows = {row["id"]: row for row in mutants.read_table()}
    failed = 0
    for mutant in arguments.ids:
        if mutant not in rows:
            raise SystemExit(f"mutant {mutant} is not in the table")
        outcome = prove(rows[mutant], arguments.jobs)
        print(f"{mutant:>3} {rows[mutant]['file']}:{rows[mutant]['line']} {outcome}")
        failed += outcome != "equivalent"
    print(f"{len(arguments.ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
