#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover-point coverage on Verilator
# ============================================================================
"""Run every registered cocotb test on Verilator and report RTL coverage.

Each argument names one test as NAME:TOP:DIR:MODULE:FILES:SEED[:PARTS], the
way dv/tests.mk registers it. PARTS splits a test module into runs of its own,
separated by slashes, each naming its cases joined by plus signs. A part is
run as NAME.CASE after its first case, and a last run, NAME.others, takes the
cases that no part names. The figures are those of verilator_coverage.
"""

import argparse
import dataclasses
import fnmatch
import hashlib
import os
import pathlib
import re
import select
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree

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
    registered: str = ""
    cases: tuple = ()
    others: tuple = ()
    result: str = "not run"
    detail: str = ""
    passed: int = 0
    listed: int = 0
    failed: int = 0
    seconds: float = 0.0
    cpu: float = 0.0
    build_seconds: list = dataclasses.field(default_factory=lambda: [0.0, 0.0, 0.0])
    coverage: pathlib.Path | None = None

    @property
    def case_filter(self):
        """COCOTB_TEST_FILTER of a part: its own cases, or those that no other part names."""
        module = re.escape(self.module)
        if self.cases:
            return rf"^{module}\.({'|'.join(map(re.escape, self.cases))})$"
        if self.others:
            return rf"^{module}\.(?!({'|'.join(map(re.escape, self.others))})$)"
        return ""

    @property
    def model(self):
        slug = re.sub(r"[^A-Za-z0-9]+", "_", pathlib.Path(self.files).with_suffix("").as_posix())
        return OUT / "build" / f"{self.top}-{slug}"


def parse_test(text):
    """The runs of one registered test: the whole module, or one per part."""
    fields = text.split(":")
    if len(fields) not in (6, 7) or not all(fields[:5]):
        raise SystemExit(f"bad test description {text!r}")
    name, seed = fields[0], int(fields[5] or 1)
    parts = [tuple(part.split("+")) for part in fields[6].split("/")] if fields[6:] else []
    parts = [part for part in parts if any(part)]
    if not parts:
        return [Test(*fields[:5], seed, registered=name)]
    named = [case for part in parts for case in part]
    if not all(named) or len(set(named)) != len(named):
        raise SystemExit(f"{name}: each part must name different cases: {fields[6]!r}")
    tests = [Test(f"{name}.{part[0]}", *fields[1:5], seed, registered=name, cases=part)
             for part in parts]
    tests.append(Test(f"{name}.others", *fields[1:5], seed, registered=name,
                      others=tuple(named)))
    return tests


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


def measured(command, timeout=None, **options):
    """Run a command and return its exit code, its CPU seconds and whether it timed out.

    The CPU time counts the command's own children, so it stays comparable
    on a busy machine where the wall time does not.
    """
    process = subprocess.Popen(command, **options)
    expired = threading.Event()

    def stop():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime, expired.is_set()


# ============================================================================
# Build and run
# ============================================================================

def build_model(test, jobserver, times):
    """Build the model of a test's toplevel and file list, and return the error.

    times takes the wall seconds of the Verilator and C++ compile steps, and the
    CPU seconds of both.
    """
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

    # All compiles and runs share one pool of job slots
    env = dict(os.environ, MAKEFLAGS=f"-j --jobserver-auth={jobserver[0]},{jobserver[1]}")
    log = test.model / "build.log"
    runtime = None
    with open(log, "w") as stream:
        for step, command in enumerate((verilate, compile_model)):
            if step:
                runtime, shared = runtime_objects(obj, compile_model)
                if shared:
                    command = command + ["VK_GLOBAL_OBJS=", "LOADLIBES=" + " ".join(shared)]
            stream.write(" ".join(command) + "\n")
            stream.flush()
            start = time.monotonic()
            status, cpu, _ = measured(command, cwd=ROOT, stdout=stream,
                                      stderr=subprocess.STDOUT, env=env, pass_fds=jobserver)
            times[step] = time.monotonic() - start
            times[2] += cpu
            if status:
                errors = [line for line in log.read_text(errors="replace").splitlines()
                          if "%Error" in line or "error:" in line]
                return errors[0].strip() if errors else f"{command[0]} exited {status}"
    if runtime:
        publish_runtime(obj, *runtime)
    return ""


def runtime_objects(obj, compile_model):
    """The Verilator runtime objects of a model, compiled once for all models alike.

    The runtime (verilated.o and the like) depends only on the compile
    commands, so models whose commands for it are the same link one copy.
    Returns what the first model of a kind must publish, else the objects to
    link.
    """
    names, listing = [], False
    for line in (obj / "Vtop_classes.mk").read_text().splitlines():
        if line.startswith(("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW")):
            listing = True
        elif listing:
            name = line.strip().rstrip("\\").strip()
            if name:
                names.append(name + ".o")
            listing = line.rstrip().endswith("\\")
    if not names:
        return None, []
    env = {name: value for name, value in os.environ.items()
           if name not in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS")}
    commands = subprocess.run([*compile_model, "-n", "-B", *names], cwd=ROOT, env=env,
                              capture_output=True, text=True)
    if commands.returncode:
        return None, []
    lines = [line for line in commands.stdout.splitlines() if not line.startswith("make")]
    key = hashlib.sha1("\n".join(lines).encode()).hexdigest()[:16]
    folder = (OUT / "build" / "runtime" / key).resolve()
    if (folder / "done").exists():
        return None, [str(folder / name) for name in names]
    return (folder, names), []


def publish_runtime(obj, folder, names):
    staging = folder.with_name(f"{folder.name}.{os.getpid()}.{threading.get_ident()}")
    shutil.rmtree(staging, ignore_errors=True)
    staging.mkdir(parents=True)
    for name in names:
        shutil.copy2(obj / name, staging / name)
    (staging / "done").write_text("")
    try:
        staging.rename(folder)
    except OSError:
        shutil.rmtree(staging, ignore_errors=True)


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
               COCOTB_TEST_FILTER=test.case_filter,
               TOPLEVEL_LANG="verilog", DMSN_ROOT=str(ROOT),
               PYTHONPATH=os.pathsep.join(filter(None, [
                   str(ROOT / test.test_dir), str(ROOT / "dv" / "lib"),
                   os.environ.get("PYTHONPATH")])))
    command = [str(ROOT / test.model / "obj" / test.top), f"+verilator+seed+{test.seed}",
               *RUN_ARGS]
    with open(folder / "sim.log", "w") as stream:
        status, test.cpu, expired = measured(command, timeout, cwd=folder, env=env,
                                             stdout=stream, stderr=subprocess.STDOUT)
    if expired:
        test.result, test.detail, test.failed = "timeout", f"stopped after {timeout} s", 1
    test.seconds = time.monotonic() - start
    if test.result != "timeout":
        judge(test, folder, known, status)
    return test


def judge(test, folder, known, status):
    """Set the result as check_results.py judges it, then require coverage data."""
    test.passed, listed, failures = check_results.judge(folder / "results.xml", known,
                                                         VERILATOR_ERROR, test.registered)
    if status < 0:
        failures.insert(0, f"simulator killed by signal {-status}")
    if test.cases and test.passed + len(listed):
        ran = {case.get("name") for case in
               ElementTree.parse(folder / "results.xml").getroot().iter("testcase")}
        missing = sorted(set(test.cases) - ran)
        if missing:
            failures.append("cases not run: " + " ".join(missing))
    test.listed, test.failed = len(listed), len(failures)
    if failures:
        test.result, test.detail = "fail", "; ".join(failures)
    elif not (folder / "coverage.dat").exists():
        test.result, test.detail, test.failed = "no data", "no coverage.dat written", 1
    else:
        test.result = "known issue" if listed else "pass"
        test.detail = "; ".join(listed)
        test.coverage = folder / "coverage.dat"


def take_slot(reader):
    """Read one token from the jobserver pipe, which make may have left non-blocking."""
    while True:
        try:
            if os.read(reader, 1):
                return
        except BlockingIOError:
            pass
        select.select([reader], [], [])


def run_tests(order, args, known):
    """Build every model and run every test, within one pool of job slots.

    A slot is a token of the jobserver pipe that the compiles share, so a
    model's make takes slots beside the running tests. Every test ranks by
    its place in --first (the tests not named there rank last, equal), and
    every model by its best test. A free slot goes to the best ranked of the
    next model to build (at most --builds at a time) and the ready tests, a
    model first on equal rank. A test waits while a model that ranks before
    it is still to be built, so that model's make takes the free slots. The
    longest tests thus start as soon as the top-level models are built, and
    the unit models and short tests fill the slots that they leave.
    """
    first = args.first.split()
    ready, threads, building = [], [], []
    changed = threading.Condition()
    jobserver = os.pipe()
    os.write(jobserver[1], b"+" * max(args.jobs, 1))

    def rank(test):
        for name in (test.name, test.registered):
            if name in first:
                return first.index(name)
        return len(first)

    def model_rank(group):
        return min(rank(test) for test in group)

    waiting = sorted(order, key=model_rank)

    def choose():
        candidates = []
        if waiting and len(building) < args.builds:
            candidates.append((model_rank(waiting[0]), 0, build))
        if ready:
            candidates.append((min(rank(test) for test in ready), 1, run))
        if not candidates:
            return None
        best, _, work = min(candidates)
        held = min((model_rank(group) for group in building + waiting), default=best)
        return None if work is run and best > held else work

    def build(group):
        try:
            error = build_model(group[0], jobserver, group[0].build_seconds)
        except Exception as failure:
            error = f"build stopped: {failure}"
        with changed:
            for test in group:
                if error:
                    test.result, test.detail, test.failed = "not built", error, 1
                else:
                    ready.append(test)
            building.remove(group)
            changed.notify()
        os.write(jobserver[1], b"+")

    def run(test):
        try:
            run_test(test, args.timeout, known)
        finally:
            os.write(jobserver[1], b"+")

    while True:
        with changed:
            while choose() is None and (waiting or building or ready):
                changed.wait()
            if not (waiting or building or ready):
                break
        take_slot(jobserver[0])
        with changed:
            work = choose()
            if work is build:
                item = waiting.pop(0)
                building.append(item)
            elif work is run:
                ready.sort(key=rank)
                item = ready.pop(0)
        if work is None:
            os.write(jobserver[1], b"+")
            continue
        thread = threading.Thread(target=work, args=(item,))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()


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
    parser.add_argument("tests", nargs="*", help="NAME:TOP:DIR:MODULE:FILES:SEED[:PARTS]")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--only", default="", help="run only these tests or parts")
    parser.add_argument("--first", default="", help="tests or parts to start ahead of the others")
    parser.add_argument("--builds", type=int, default=2, help="models built at once")
    parser.add_argument("--known", help=f"known failing test cases (default {KNOWN})")
    args = parser.parse_args()
    known = check_results.known_failures(pathlib.Path(args.known).resolve() if args.known
                                         else ROOT / KNOWN)
    os.chdir(ROOT)
    start = time.monotonic()

    tests = [test for text in args.tests for test in parse_test(text)]
    only = set(args.only.split())
    names = {test.name for test in tests} | {test.registered for test in tests}
    unknown = (only | set(args.first.split())) - names
    tests = [test for test in tests if not only or {test.name, test.registered} & only]
    if unknown or not tests:
        print(f"COVERAGE FAIL no registered test {' '.join(sorted(unknown))}".rstrip())
        return 1
    exclusions = read_exclusions(EXCLUSIONS)

    # One model per toplevel and file list, the largest first
    models = {}
    for test in tests:
        models.setdefault(test.model, []).append(test)
    order = sorted(models.values(), key=lambda group: -len(sources(ROOT / group[0].files)))

    run_tests(order, args, known)

    width = max(len(group[0].model.name) for group in order)
    print(f"{'Model':<{width}} {'Tests':>5} {'Verilate s':>10} {'Compile s':>9} {'CPU s':>7}")
    for group in order:
        verilate, compile_model, cpu = group[0].build_seconds
        print(f"{group[0].model.name:<{width}} {len(group):>5} {verilate:>10.0f} "
              f"{compile_model:>9.0f} {cpu:>7.0f}")
    print()
    width = max(26, *(len(test.name) for test in tests))
    print(f"{'Test':<{width}} {'Toplevel':<18} {'Result':<12} {'Time s':>7} {'CPU s':>7}  Detail")
    for test in tests:
        print(f"{test.name:<{width}} {test.top:<18} {test.result:<12} {test.seconds:7.0f} "
              f"{test.cpu:7.0f}  {test.detail[:160]}")
    builds = sum(group[0].build_seconds[2] for group in order)
    runs = sum(test.cpu for test in tests)
    print(f"CPU time: builds {builds:.0f} s, tests {runs:.0f} s")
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
