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


def judge(path, known, pattern=ERROR_PATTERN, name=None):
    """Passed cases, listed known failures and failures of one test.

    The test's log is the sim.log beside its results file, and every line of
    it that matches pattern is an error of the test's assertions, listed as
    NAME.assertions (the folder's name unless given).
    """
    passed, listed, failures = 0, [], []
    try:
        cases = list(ElementTree.parse(path).getroot().iter("testcase"))
    except FileNotFoundError:
        return 0, [], [f"{path}: no results file (simulation did not run)"]
    except (OSError, ElementTree.ParseError) as error:
        return 0, [], [f"{path}: results file not read ({error})"]
    for case in cases:
        test = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            if test in known:
                listed.append(test)
            else:
                failures.append(f"FAIL {test}")
        elif case.find("skipped") is not None:
            failures.append(f"SKIPPED {test}")
        else:
            passed += 1
    if not cases:
        failures.append(f"{path}: no test executed")

    log = path.parent / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines()
              if pattern.search(line)] if log.exists() else ["no simulator log"]
    if errors:
        test = f"{name or path.parent.name}.assertions"
        if test in known:
            listed.append(test)
        else:
            failures.append(f"FAIL {test}: {len(errors)} simulator errors, first: "
                            f"{errors[0].strip()}")
    return passed, listed, failures


def main():
    known = known_failures(pathlib.Path(sys.argv[1]))
    passed, listed, bad = 0, 0, []
    for name in sys.argv[2:]:
        count, known_seen, failures = judge(pathlib.Path(name), known)
        passed += count
        listed += len(known_seen)
        bad += failures
        for test in known_seen:
            print(f"KNOWN ISSUE {test}")
    for line in bad:
        print(line)
    print(f"{passed} passed, {len(bad)} failed")
    if listed:
        print(f"{listed} known issues failed as listed")
    return 1 if bad or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
