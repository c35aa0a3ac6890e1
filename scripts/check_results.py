#!/usr/bin/env python3
# ============================================================================
# check_results.py : reads cocotb results files and known failures
# ============================================================================
"""Exit non-zero unless every test ran and passed or is a listed known issue."""

import pathlib
import sys
import re
import xml.etree.ElementTree as ElementTree

# The simulator's error line format is kept with the tool scripts
ERROR_PATTERN = re.compile(
    (pathlib.Path(__file__).resolve().parent.parent / "tools" / "sim_error_pattern")
    .read_text().strip())


def known_failures(path):
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line)
    return names


def main():
    known = known_failures(pathlib.Path(sys.argv[1]))
    passed = failed = listed = 0
    bad = []
    for name in sys.argv[2:]:
        path = pathlib.Path(name)
        if not path.exists():
            bad.append(f"{name}: no results file (simulation did not run)")
            failed += 1
            continue
        cases = ElementTree.parse(path).getroot().iter("testcase")
        count = 0
        for case in cases:
            count += 1
            test = f"{case.get('classname')}.{case.get('name')}"
            if case.find("failure") is not None or case.find("error") is not None:
                if test in known:
                    listed += 1
                    print(f"KNOWN ISSUE {test}")
                else:
                    failed += 1
                    bad.append(f"FAIL {test}")
            elif case.find("skipped") is not None:
                failed += 1
                bad.append(f"SKIPPED {test}")
            else:
                passed += 1
        if count == 0:
            failed += 1
            bad.append(f"{name}: no test executed")
        log = path.parent / "sim.log"
        errors = [line for line in log.read_text(errors="replace").splitlines()
                  if ERROR_PATTERN.search(line)] if log.exists() else ["no simulator log"]
        if errors:
            test = f"{path.parent.name}.assertions"
            if test in known:
                listed += 1
                print(f"KNOWN ISSUE {test}")
            else:
                failed += 1
                bad.append(f"FAIL {test}: {len(errors)} simulator errors, first: {errors[0]}")
    for line in bad:
        print(line)
    print(f"{passed} passed, {failed} failed")
    if listed:
        print(f"{listed} known issues failed as listed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
