#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover-point coverage on Verilator
# ============================================================================
"""Run every registered cocotb test on Verilator and report RTL coverage.

Each argument names one test as NAME:TOP:DIR:MODULE:FILES:SEED, the way
dv/tests.mk registers it. The figures are those of verilator_coverage.
"""

import argparse
import concurrent.futures
import dataclasses
import fnmatch
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

import check_results

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = pathlib.Path(os.environ.get("BUILD_DIR") or "build") / "coverage"
RTL_EXCLUDED = ("rtl/checkers/*", "rtl/dmsn_hash_pkg.sv")
CHECKERS = "rtl/checkers/*.sv"
EXCLUSIONS = pathlib.Path("dv/coverage/exclusions.txt")
KNOWN = pathlib.Path("dv/known_failing.txt")
HEADER = "# SystemC::Coverage-3"

# Assertion failures must not stop the run, so the error limit is raised and
# the errors are counted from the log after the test. The model starts from
# random values, seeded per test. The model exits 1 after any error, so only
# a signal counts as a crash.
VERILATOR_ARGS = ["--coverage-line", "--coverage-user", "--assert", "--timing",
                  "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
RUN_ARGS = ["+verilator+rand+reset+2", "+verilator+error+limit+100000"]
VERILATOR_ERROR = re.compile("%Error")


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
    passed: int = 0
    listed: int = 0
    failed: int = 0
    seconds: float = 0.0
    coverage: pathlib.Path | None = None

    @property
    def model(self):
        slug = re.sub(r"[^A-Za-z0-9]+", "_", pathlib.Path(self.files).with_suffix("").as_posix())
        return OUT / "build" / f"{self.top}-{slug}"


def sources(filelist, found=None):
    """Source files named by a Verilator file list, paths from the root."""
    found = set() if found is None else found
    for line in filelist.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith(("-F ", "-f ")):
            sources(filelist.parent / line[3:].strip(), found)
        elif line and not line.startswith(("-", "+")):
            found.add(os.path.relpath(os.path.normpath(filelist.parent / line), ROOT))
    return found


def is_rtl(name):
    return name.startswith("rtl/") and not any(fnmatch.fnmatch(name, p) for p in RTL_EXCLUDED)


def tool(*command):
    return subprocess.run(command, check=True, capture_output=True, text=True).stdout


def cocotb_config(option):
    return tool("cocotb-config", option).strip()


# ============================================================================
# Build and run
# ============================================================================

def build_model(test, jobserver):
    """Build the model of a test's toplevel and file list, and return the error."""
    obj = test.model / "obj"
    libs = cocotb_config("--lib-dir")
    share = pathlib.Path(cocotb_config("--share"))
    verilate = ["verilator", "-cc", "--exe", "-Mdir", str(obj), "--top-module", test.top,
                "--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", test.top,
                "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
                *VERILATOR_ARGS, str(share / "lib" / "verilator" / "verilator.cpp"),
                "-F", test.files]
    # At -Os the larger units took minutes per file to compile, and at -O0 the
    # top-level tests ran over ten times slower
    compile_model = ["make", "-C", str(obj), "-f", "Vtop.mk", "OPT_FAST=-O1"]

    # Objects are kept between runs, but only for the same options
    test.model.mkdir(parents=True, exist_ok=True)
    options = test.model / "options.txt"
    recipe = "\n".join(" ".join(command) for command in (verilate, compile_model)) + "\n"
    if not options.exists() or options.read_text() != recipe:
        shutil.rmtree(obj, ignore_errors=True)
        options.write_text(recipe)

    # All compiles share one pool of job slots
    env = dict(os.environ, MAKEFLAGS=f"-j --jobserver-auth={jobserver[0]},{jobserver[1]}")
    log = test.model / "build.log"
    with open(log, "w") as stream:
        for command in (verilate, compile_model):
            stream.write(" ".join(command) + "\n")
            stream.flush()
            status = subprocess.run(command, cwd=ROOT, stdout=stream, stderr=subprocess.STDOUT,
                                    env=env, pass_fds=jobserver).returncode
            if status:
                errors = [line for line in log.read_text(errors="replace").splitlines()
                          if "%Error" in line or "error:" in line]
                return errors[0].strip() if errors else f"{command[0]} exited {status}"
    return ""


def run_test(test, timeout, known):
    start = time.monotonic()
    folder = OUT / "run" / test.name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    env = dict(os.environ,
               PYGPI_PYTHON_BIN=cocotb_config("--python-bin"),
               GPI_USERS=cocotb_config("--libpython") + ";"
               + cocotb_config("--pygpi-entry-point"),
               COCOTB_TEST_MODULES=test.module, COCOTB_TOPLEVEL=test.top,
               COCOTB_RESULTS_FILE=str(ROOT / folder / "results.xml"),
               COCOTB_RANDOM_SEED=str(test.seed), COCOTB_TRUST_INERTIAL_WRITES="1",
               TOPLEVEL_LANG="verilog", DMSN_ROOT=str(ROOT),
               PYTHONPATH=os.pathsep.join(filter(None, [
                   str(ROOT / test.test_dir), str(ROOT / "dv" / "lib"),
                   os.environ.get("PYTHONPATH")])))
    command = [str(ROOT / test.model / "obj" / test.top), f"+verilator+seed+{test.seed}",
               *RUN_ARGS]
    with open(folder / "sim.log", "w") as stream:
        try:
            status = subprocess.run(command, cwd=folder, env=env, stdout=stream,
                                    stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            test.result, test.detail, test.failed = "timeout", f"stopped after {timeout} s", 1
    test.seconds = time.monotonic() - start
    if test.result != "timeout":
        judge(test, folder, known, status)
    return test


def judge(test, folder, known, status):
    """Set the result as check_results.py judges it, then require coverage data."""
    test.passed, listed, failures = check_results.judge(folder / "results.xml", known,
                                                         VERILATOR_ERROR)
    if status < 0:
        failures.insert(0, f"simulator killed by signal {-status}")
    test.listed, test.failed = len(listed), len(failures)
    if failures:
        test.result, test.detail = "fail", "; ".join(failures)
    elif not (folder / "coverage.dat").exists():
        test.result, test.detail, test.failed = "no data", "no coverage.dat written", 1
    else:
        test.result = "known issue" if listed else "pass"
        test.detail = "; ".join(listed)
        test.coverage = folder / "coverage.dat"


# ============================================================================
# Coverage data
# ============================================================================

def points(path):
    """Fields and count of every point in a coverage file."""
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        match = re.match(r"C '(.*)' (\d+)$", line)
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            yield fields, int(match.group(2))
        elif line != HEADER:
            raise SystemExit(f"{path}:{number}: unparsed line: {line[:120]!r}")


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.strip() and not line.lstrip().startswith("#"):
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not all(fields):
                raise SystemExit(f"{path}:{number}: expected 'file | pattern | reason'")
            exclusions.append(fields + [set()])
    return exclusions


def excluded_lines(name, pattern):
    """Lines that a pattern or a 'first .. last' pair of patterns spans."""
    first, _, last = pattern.partition(" .. ")
    lines, start = set(), None
    for number, text in enumerate((ROOT / name).read_text(errors="replace").splitlines(), 1):
        if start is None and re.search(first, text):
            start = number
        if start is not None:
            lines.add(number)
            if not last or re.search(last, text):
                start = None
    return lines


def split(merged, exclusions):
    """RTL line and branch points, and cover points, merged across instances.

    Every point is given its module as instance name, less the suffix that
    Verilator gives a parameter set, so that verilator_coverage adds up the
    instances and parameter sets of one module.
    """
    rtl, covers, spans = [HEADER + "\n"], [HEADER + "\n"], {}
    for fields, count in points(merged):
        name = os.path.normpath(fields["f"])
        kind, _, module = fields["page"].partition("/")
        module = module.split("__")[0]
        fields.update(f=name, page=f"{kind}/{module}", h=module)
        text = "C '" + "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
        text += f"' {count}\n"
        if fields["t"] == "user" and fnmatch.fnmatch(name, CHECKERS):
            covers.append(text)
            continue
        if fields["t"] not in ("line", "branch") or not is_rtl(name):
            continue
        for exclusion in exclusions:
            if fnmatch.fnmatch(name, exclusion[0]):
                key = (exclusion[1], name)
                if key not in spans and exclusion[1] != "*":
                    spans[key] = excluded_lines(name, exclusion[1])
                if exclusion[1] == "*" or int(fields["l"]) in spans[key]:
                    exclusion[3].add((name, fields["l"], fields.get("n"), fields["t"]))
                    break
        else:
            rtl.append(text)
    (OUT / "rtl.dat").write_text("".join(rtl))
    (OUT / "cover.dat").write_text("".join(covers))


def declared_covers():
    """Every labelled cover property of the bound checkers, with its module."""
    found = []
    for path in sorted(ROOT.glob(CHECKERS)):
        module = None
        for match in re.finditer(r"^\s*module\s+(\w+)|^[ \t]*(\w+)[ \t]*:[ \t]*\n.*cover property",
                                 path.read_text(), re.M):
            module = match.group(1) or module
            if match.group(2):
                found.append((module, match.group(2)))
    return found


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="*", help="NAME:TOP:DIR:MODULE:FILES:SEED")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--only", default="", help="run only these test names")
    parser.add_argument("--first", default="", help="tests to start ahead of the others")
    parser.add_argument("--known", help=f"known failing test cases (default {KNOWN})")
    args = parser.parse_args()
    known = check_results.known_failures(pathlib.Path(args.known).resolve() if args.known
                                         else ROOT / KNOWN)
    os.chdir(ROOT)
    start = time.monotonic()

    tests = []
    for text in args.tests:
        fields = text.split(":")
        if len(fields) != 6 or not all(fields[:5]):
            raise SystemExit(f"bad test description {text!r}")
        tests.append(Test(*fields[:5], int(fields[5] or 1)))
    unknown = set(args.only.split()) - {test.name for test in tests}
    tests = [test for test in tests if not args.only.split() or test.name in args.only.split()]
    if unknown or not tests:
        print(f"COVERAGE FAIL no registered test {' '.join(sorted(unknown))}".rstrip())
        return 1
    exclusions = read_exclusions(EXCLUSIONS)

    # One model per toplevel and file list, the largest first
    models = {}
    for test in tests:
        models.setdefault(test.model, []).append(test)
    order = sorted(models.values(), key=lambda group: -len(sources(ROOT / group[0].files)))

    # Each model's tests are ready as soon as it is built. A free job takes the
    # ready test named earliest in --first, so the longest tests start early
    first = args.first.split()
    ready, lock = [], threading.Lock()

    def run_next():
        with lock:
            ready.sort(key=lambda test: first.index(test.name) if test.name in first
                       else len(first))
            test = ready.pop(0)
        return run_test(test, args.timeout, known)

    jobserver = os.pipe()
    os.write(jobserver[1], b"+" * max(args.jobs - 1, 0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = {pool.submit(build_model, group[0], jobserver): group for group in order}
        running = []
        for future in concurrent.futures.as_completed(builds):
            error = future.result()
            for test in builds[future]:
                if error:
                    test.result, test.detail, test.failed = "not built", error, 1
                else:
                    with lock:
                        ready.append(test)
                    running.append(pool.submit(run_next))
        for future in running:
            future.result()

    print(f"{'Test':<26} {'Toplevel':<18} {'Result':<12} {'Time s':>7}  Detail")
    for test in tests:
        print(f"{test.name:<26} {test.top:<18} {test.result:<12} {test.seconds:7.0f}  "
              f"{test.detail[:160]}")
    print(f"{sum(test.passed for test in tests)} passed, "
          f"{sum(test.failed for test in tests)} failed")
    if any(test.listed for test in tests):
        print(f"{sum(test.listed for test in tests)} known issues failed as listed")
    print()

    # Merge, then figures from verilator_coverage
    data = [str(test.coverage) for test in tests if test.coverage]
    if not data:
        print("FAIL no coverage data\nCOVERAGE line=- branch=- covers=-")
        return 1
    tool("verilator_coverage", "--write", str(OUT / "merged.dat"), *data)
    split(OUT / "merged.dat", exclusions)
    shutil.rmtree(OUT / "annotated", ignore_errors=True)
    report = tool("verilator_coverage", "--report", "hierarchy", str(OUT / "rtl.dat"))
    print(report[report.find("Design Unit"):] if "Design Unit" in report else report)
    report = tool("verilator_coverage", "--annotate", str(OUT / "annotated"), str(OUT / "rtl.dat"))
    print(report)
    figures = {}
    for kind, hit, total in re.findall(r"^\s*(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)",
                                       report, re.M):
        figures.setdefault(kind, (int(hit), int(total)))

    print("Exclusions")
    for file, pattern, reason, excluded in exclusions:
        print(f"  {file} | {pattern} | {len(excluded)} points | {reason}")
    print()

    # Cover points, each summed over its instances and tests
    counts = {}
    for fields, count in points(OUT / "cover.dat"):
        key = (fields["page"].partition("/")[2], fields["o"])
        counts[key] = counts.get(key, 0) + count
    declared = declared_covers()
    print(f"{'Checker':<26} {'Cover point':<30} {'Count':>9}")
    for module, label in declared:
        count = counts.get((module, label))
        print(f"{module:<26} {label:<30} {'not built' if count is None else count:>9}")
    missed = [f"{module}.{label}" for module, label in declared if not counts.get((module, label))]
    print()

    # RTL files that no model whose tests ran compiled
    measured = set()
    for test in tests:
        if test.coverage:
            measured |= sources(ROOT / test.files)
    whole = [file for file, pattern, _, _ in exclusions if pattern == "*"]
    unmeasured = sorted(name for name in (str(path.relative_to(ROOT))
                                          for path in ROOT.glob("rtl/**/*.sv"))
                        if is_rtl(name) and name not in measured
                        and not any(fnmatch.fnmatch(name, p) for p in whole))

    problems = []
    bad = [test.name for test in tests if test.result not in ("pass", "known issue")]
    if bad:
        problems.append(f"{len(bad)} of {len(tests)} tests did not pass: " + " ".join(bad))
    if not sum(test.passed for test in tests):
        problems.append("no test case passed")
    if unmeasured:
        problems.append("RTL files not measured: " + " ".join(unmeasured))
    percent = {}
    for kind in ("line", "branch"):
        if kind not in figures:
            problems.append(f"no {kind} figure in the verilator_coverage summary")
        hit, total = figures.get(kind, (0, 0))
        percent[kind] = 100.0 * hit / total if total else 0.0
        if percent[kind] < args.target:
            problems.append(f"{kind} coverage {percent[kind]:.1f}% under {args.target:g}%")
    if missed:
        problems.append(f"{len(missed)} of {len(declared)} cover points not hit: "
                        + " ".join(missed))
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"run time {time.monotonic() - start:.0f} s, {len(data)} coverage files merged, "
          f"sources annotated in {OUT / 'annotated'}")
    print(f"COVERAGE line={percent['line']:.1f}% branch={percent['branch']:.1f}% "
          f"covers={len(declared) - len(missed)}/{len(declared)} target={args.target:g}%")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
