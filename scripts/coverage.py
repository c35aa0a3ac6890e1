#!/usr/bin/env python3
# ============================================================================
# coverage.py : line and branch coverage of the RTL on Verilator
# ============================================================================
"""Run every registered cocotb test on Verilator and report RTL coverage.

Each argument names one test as NAME:TOP:DIR:MODULE:FILES:SEED, the way
dv/tests.mk registers it. The run fails when a test does not build or leaves
no coverage data, when a test fails, or when the total line or branch figure
is under the target.
"""

import argparse
import collections
import concurrent.futures
import dataclasses
import fnmatch
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = pathlib.Path("build/coverage")

RTL_EXCLUDED = ("rtl/checkers/*", "rtl/dmsn_hash_pkg.sv")
POINT_TYPES = ("line", "branch")

# Assertion failures must not stop the run, so the error limit is raised and
# the errors are counted from the log after the test. Every variable starts at
# zero. With random start values the reset input can start high, and the bound
# checkers then fire at the clock edge of time zero, before the testbench
# drives the reset.
VERILATOR_ARGS = [
    "--coverage-line",
    "--assert",
    "--timing",
    "--timescale", "1ns/1ps",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]
RUN_ARGS = ["+verilator+rand+reset+0", "+verilator+error+limit+100000"]


@dataclasses.dataclass
class Test:
    name: str
    top: str
    test_dir: str
    module: str
    files: str
    seed: int
    result: str = "not run"
    detail: str = ""
    seconds: float = 0.0
    coverage: pathlib.Path | None = None


@dataclasses.dataclass
class Build:
    top: str
    files: str
    folder: pathlib.Path
    tests: list = dataclasses.field(default_factory=list)
    ok: bool = False
    detail: str = ""
    seconds: float = 0.0
    sources: set = dataclasses.field(default_factory=set)


# ============================================================================
# Test registry and file lists
# ============================================================================

def parse_test(text):
    fields = text.split(":")
    if len(fields) != 6 or not all(fields[:5]):
        raise SystemExit(f"bad test description {text!r}")
    name, top, test_dir, module, files, seed = fields
    return Test(name, top, test_dir, module, files, int(seed or 1))


def expand_filelist(path, found=None):
    """Source files named by a Verilator file list, paths from the root."""
    found = set() if found is None else found
    base = path.parent
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith(("-F ", "-f ")):
            expand_filelist(base / line[3:].strip(), found)
        elif not line.startswith("-"):
            found.add(os.path.relpath(os.path.normpath(base / line), ROOT))
    return found


def rtl_files():
    files = set()
    for path in (ROOT / "rtl").rglob("*.sv"):
        name = path.relative_to(ROOT).as_posix()
        if not any(fnmatch.fnmatch(name, pattern) for pattern in RTL_EXCLUDED):
            files.add(name)
    return files


def is_rtl(name):
    return name.startswith("rtl/") and not any(
        fnmatch.fnmatch(name, pattern) for pattern in RTL_EXCLUDED)


# ============================================================================
# Build and run
# ============================================================================

def build_model(build, jobserver):
    start = time.monotonic()
    build.folder.mkdir(parents=True, exist_ok=True)
    log = build.folder / "build.log"
    libs = run_text(["cocotb-config", "--lib-dir"])
    share = pathlib.Path(run_text(["cocotb-config", "--share"]))
    verilate = [
        "verilator", "-cc", "--exe",
        "-Mdir", str(build.folder / "obj"),
        "--top-module", build.top,
        "--vpi", "--public-flat-rw",
        "--prefix", "Vtop",
        "-o", build.top,
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        *VERILATOR_ARGS,
        str(share / "lib" / "verilator" / "verilator.cpp"),
        "-F", build.files,
    ]
    # The model is compiled at -O1. At -Os the larger units took minutes per
    # file to compile, and at -O0 the top-level tests ran over ten times slower.
    compile_model = ["make", "-C", str(build.folder / "obj"), "-f", "Vtop.mk", "OPT_FAST=-O1"]
    try:
        build.sources = expand_filelist(ROOT / build.files)
    except OSError as error:
        build.detail = f"file list: {error}"
        build.seconds = time.monotonic() - start
        return build

    # Objects are kept between runs, but only for the same options
    options = build.folder / "options.txt"
    recipe = "\n".join(" ".join(command) for command in (verilate, compile_model)) + "\n"
    if not options.exists() or options.read_text() != recipe:
        shutil.rmtree(build.folder / "obj", ignore_errors=True)
        options.write_text(recipe)
    # Every compile shares one pool of job slots, so the top-level builds take
    # the whole machine once the small ones are done.
    env = dict(os.environ, MAKEFLAGS=f"-j --jobserver-auth={jobserver[0]},{jobserver[1]}")
    with open(log, "w") as stream:
        for command in (verilate, compile_model):
            stream.write(" ".join(command) + "\n")
            stream.flush()
            status = subprocess.run(command, cwd=ROOT, stdout=stream, stderr=subprocess.STDOUT,
                                    env=env, pass_fds=jobserver).returncode
            if status:
                build.detail = first_error(log) or f"{command[0]} exited with {status}"
                break
        else:
            build.ok = True
    build.seconds = time.monotonic() - start
    return build


def run_test(test, build, timeout, known):
    start = time.monotonic()
    folder = OUT / "run" / test.name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    results = folder / "results.xml"
    env = dict(os.environ)
    env.update({
        "PYGPI_PYTHON_BIN": run_text(["cocotb-config", "--python-bin"]),
        "GPI_USERS": run_text(["cocotb-config", "--libpython"]) + ";"
                     + run_text(["cocotb-config", "--pygpi-entry-point"]),
        "COCOTB_TEST_MODULES": test.module,
        "COCOTB_TOPLEVEL": test.top,
        "COCOTB_RESULTS_FILE": str(ROOT / results),
        "COCOTB_RANDOM_SEED": str(test.seed),
        "COCOTB_TRUST_INERTIAL_WRITES": "1",
        "TOPLEVEL_LANG": "verilog",
        "PYTHONPATH": os.pathsep.join(filter(None, [
            str(ROOT / test.test_dir), str(ROOT / "dv" / "lib"), env.get("PYTHONPATH")])),
        "DMSN_ROOT": str(ROOT),
    })
    command = [str(ROOT / build.folder / "obj" / build.top),
               f"+verilator+seed+{test.seed}", *RUN_ARGS]
    with open(folder / "sim.log", "w") as stream:
        try:
            subprocess.run(command, cwd=folder, env=env, stdout=stream,
                           stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            test.result = "timeout"
            test.detail = f"stopped after {timeout} s"
    test.seconds = time.monotonic() - start
    if (folder / "coverage.dat").exists() and test.result != "timeout":
        test.coverage = folder / "coverage.dat"
    if test.result != "timeout":
        judge(test, folder, known)
    return test


def judge(test, folder, known):
    """Set the result from the results file and the assertion errors."""
    failures, listed, cases = [], [], 0
    if (folder / "results.xml").exists():
        for case in ElementTree.parse(folder / "results.xml").getroot().iter("testcase"):
            cases += 1
            name = f"{case.get('classname')}.{case.get('name')}"
            if case.find("failure") is not None or case.find("error") is not None:
                (listed if name in known else failures).append(name)
            elif case.find("skipped") is not None:
                failures.append(f"{name} skipped")
    log = (folder / "sim.log").read_text(errors="replace").splitlines()
    errors = [line.strip() for line in log if "%Error" in line]
    if errors:
        name = f"{test.name}.assertions"
        (listed if name in known else failures).append(f"{len(errors)} errors: {errors[0]}")
    if not cases:
        test.result = "no result"
        test.detail = "no test case ran"
    elif failures:
        test.result = "fail"
        test.detail = "; ".join(failures)
    else:
        test.result = "known issue" if listed else "pass"
        test.detail = "; ".join(listed)
    if test.coverage is None and test.result in ("pass", "known issue"):
        test.result = "no data"
        test.detail = "no coverage.dat written"


def first_error(log):
    for line in log.read_text(errors="replace").splitlines():
        if "%Error" in line or "error:" in line:
            return line.strip()
    return ""


def run_text(command):
    return subprocess.run(command, check=True, capture_output=True, text=True).stdout.strip()


# ============================================================================
# Coverage data
# ============================================================================

@dataclasses.dataclass
class Exclusion:
    file: str
    pattern: str
    reason: str
    points: int = 0

    def lines(self, text):
        """Source lines covered, from a pattern or a 'first .. last' pair."""
        first, _, last = self.pattern.partition(" .. ")
        covered = set()
        start = None
        for number, line in enumerate(text, 1):
            if start is None and re.search(first, line):
                start = number
            if start is not None:
                covered.add(number)
                if not last or re.search(last, line):
                    start = None
        return covered


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise SystemExit(f"{path}:{number}: expected 'file | pattern | reason'")
        exclusions.append(Exclusion(*fields))
    return exclusions


def read_points(path):
    """Merged points keyed by file, line, column, type and comment."""
    points = collections.defaultdict(lambda: [0, ""])
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") not in POINT_TYPES:
            continue
        name = os.path.normpath(fields["f"])
        key = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[key][0] += int(match.group(2))
        points[key][1] = fields.get("S", "") or points[key][1]
    return points


def spanned_lines(span, first):
    lines = set()
    for part in filter(None, span.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def excluded_by(key, exclusions, spans):
    name, line = key[0], key[1]
    for index, exclusion in enumerate(exclusions):
        if not fnmatch.fnmatch(name, exclusion.file):
            continue
        if exclusion.pattern == "*":
            return exclusion
        if (index, name) not in spans:
            text = (ROOT / name).read_text(errors="replace").splitlines()
            spans[index, name] = exclusion.lines(text)
        if line in spans[index, name]:
            return exclusion
    return None


def is_branch(key):
    """If and else arms, ternary arms and case items."""
    return key[3] == "branch" or key[4] == "case"


def summarize(points, exclusions):
    """Line and branch counts per RTL file after the exclusions."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed = []
    spans = {}
    for key, (count, span) in sorted(points.items()):
        name, first = key[0], key[1]
        if not is_rtl(name):
            continue
        exclusion = excluded_by(key, exclusions, spans)
        if exclusion:
            exclusion.points += 1
            continue
        for line in spanned_lines(span, first):
            lines[name][line] = lines[name].get(line, False) or count > 0
        if is_branch(key):
            branches[name][0] += 1
            branches[name][1] += count > 0
        if not count:
            missed.append(f"{name}:{first}: {key[3]} {key[4]}")
    (OUT / "missed.txt").write_text("".join(line + "\n" for line in missed))
    table = {}
    for name in set(lines) | set(branches):
        hit = sum(lines[name].values())
        table[name] = (len(lines[name]), hit, *branches[name])
    return table


# ============================================================================
# Report
# ============================================================================

def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def print_tests(builds, tests):
    print(f"{'Test':<22} {'Toplevel':<18} {'Result':<12} {'Time s':>7}  Detail")
    for test in tests:
        print(f"{test.name:<22} {test.top:<18} {test.result:<12} {test.seconds:7.0f}  "
              f"{test.detail[:160]}")
    print()
    print(f"{'Build':<52} {'Tests':>5} {'Time s':>7}  Result")
    for build in builds:
        state = "ok" if build.ok else f"does not compile: {build.detail[:160]}"
        print(f"{build.top + ' ' + build.files:<52} {len(build.tests):>5} "
              f"{build.seconds:7.0f}  {state}")
    print()


def print_table(table, missing, exclusions, target):
    print(f"{'RTL file':<38} {'Lines':>11} {'Line %':>7} {'Branches':>11} {'Branch %':>9}")
    total = [0, 0, 0, 0]
    for name in sorted(table):
        lines, lines_hit, branches, branches_hit = table[name]
        total = [a + b for a, b in zip(total, table[name])]
        flag = ""
        if (lines and 100 * lines_hit < target * lines) or \
           (branches and 100 * branches_hit < target * branches):
            flag = "  under target"
        print(f"{name:<38} {lines_hit:>5}/{lines:<5} {percent(lines_hit, lines):>7} "
              f"{branches_hit:>5}/{branches:<5} {percent(branches_hit, branches):>9}{flag}")
    for name in sorted(missing):
        print(f"{name:<38} {'not measured, no test that builds it ran'}")
    print(f"{'Total':<38} {total[1]:>5}/{total[0]:<5} {percent(total[1], total[0]):>7} "
          f"{total[3]:>5}/{total[2]:<5} {percent(total[3], total[2]):>9}")
    print()
    if exclusions:
        print("Exclusions")
        for exclusion in exclusions:
            used = f"{exclusion.points} point{'' if exclusion.points == 1 else 's'}"
            print(f"  {exclusion.file} | {exclusion.pattern} | {used} | {exclusion.reason}")
        print()
    return total


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="*", help="NAME:TOP:DIR:MODULE:FILES:SEED")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known", default="dv/known_failing.txt")
    parser.add_argument("--only", default="", help="run only these test names")
    args = parser.parse_args()
    os.chdir(ROOT)
    start = time.monotonic()

    # Registry
    tests = [parse_test(text) for text in args.tests]
    if args.only.split():
        tests = [test for test in tests if test.name in args.only.split()]
    if not tests:
        print("COVERAGE FAIL no registered test")
        return 1
    known = set()
    if pathlib.Path(args.known).exists():
        for line in pathlib.Path(args.known).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)
    exclusions = read_exclusions(pathlib.Path(args.exclusions))

    # One build per toplevel and file list
    builds = {}
    for test in tests:
        key = (test.top, test.files)
        if key not in builds:
            slug = re.sub(r"[^A-Za-z0-9]+", "_", pathlib.Path(test.files).with_suffix("").as_posix())
            builds[key] = Build(test.top, test.files, OUT / "build" / f"{test.top}-{slug}")
        builds[key].tests.append(test)
    order = sorted(builds.values(), key=lambda build: -len(expand_sources(build)))

    # Builds first, then each build's tests as it completes
    jobserver = os.pipe()
    os.write(jobserver[1], b"+" * max(args.jobs - 1, 0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {pool.submit(build_model, build, jobserver): build for build in order}
        running = []
        for future in concurrent.futures.as_completed(pending):
            build = future.result()
            for test in build.tests:
                if build.ok:
                    running.append(pool.submit(run_test, test, build, args.timeout, known))
                else:
                    test.result = "not built"
                    test.detail = "RTL or testbench does not compile on Verilator"
        concurrent.futures.wait(running)
        for future in running:
            future.result()

    # Merge
    data = [str(test.coverage) for test in tests if test.coverage]
    merged = OUT / "merged.dat"
    merged.unlink(missing_ok=True)
    if data:
        subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True,
                       stdout=subprocess.DEVNULL)
        shutil.rmtree(OUT / "annotated", ignore_errors=True)
        subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"),
                        str(merged)], check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged) if merged.exists() else {}
    table = summarize(points, exclusions)

    # RTL files no passing build compiled
    measured = set()
    for build in builds.values():
        if build.ok and any(test.coverage for test in build.tests):
            measured |= build.sources
    whole = [exclusion.file for exclusion in exclusions if exclusion.pattern == "*"]
    missing = {name for name in rtl_files() - measured
               if not any(fnmatch.fnmatch(name, pattern) for pattern in whole)}

    # Report
    print_tests(list(builds.values()), tests)
    total = print_table(table, missing, exclusions, args.target)
    line_figure = 100.0 * total[1] / total[0] if total[0] else 0.0
    branch_figure = 100.0 * total[3] / total[2] if total[2] else 0.0
    problems = []
    bad = [test.name for test in tests if test.result not in ("pass", "known issue")]
    if bad:
        problems.append(f"{len(bad)} of {len(tests)} tests did not pass on Verilator: "
                        + " ".join(bad))
    if missing:
        problems.append(f"{len(missing)} RTL files not measured")
    if not total[0] or not total[2]:
        problems.append("no coverage data")
    if line_figure < args.target or branch_figure < args.target:
        problems.append("under target")
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"run time {time.monotonic() - start:.0f} s, {len(data)} coverage files merged "
          f"into {merged}, points not hit in {OUT / 'missed.txt'}")
    print(f"COVERAGE line={line_figure:.1f}% branch={branch_figure:.1f}% "
          f"target={args.target:g}%")
    return 1 if problems else 0


def expand_sources(build):
    try:
        return expand_filelist(ROOT / build.files)
    except OSError:
        return set()


if __name__ == "__main__":
    sys.exit(main())
