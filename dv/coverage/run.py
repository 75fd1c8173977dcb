#!/usr/bin/env python3
import argparse
import concurrent.futures
import copy
import json
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

HERE = Path(__file__).resolve().parent
TESTS = Path("dv/tests.list")
RUNS = HERE / "runs.list"
EXCLUSIONS = HERE / "exclusions.list"
CONFIG = HERE / "coverage.vlt"
TEST_PLAN = Path("doc/test_plan.rst")

# BUILDS
# The run-once code is compiled at -O0, and so is the rest of a build whose runs take less than
# about a tenth of its compile time. The builds below run longer, and their instrumented C++ is
# compiled at -O2, which takes two to two and a half times as long as -O0 to compile and runs five
# to six times as fast. The generated functions are tens of thousands of lines long, and on them most of
# the compile time of -O2 goes into the alias queries of value numbering, partial redundancy
# elimination, code hoisting, global CSE and SLP vectorization. With the queries capped and those
# passes left out, -O2 compiles no slower than -O1.
OPTIMIZED = {Path(name) for name in (
    "dv/standalone", "dv/unit/aligner", "dv/unit/bunch_group", "dv/unit/counters",
    "dv/unit/counters/small", "dv/unit/histogram/small", "dv/unit/matrix",
    "dv/unit/prescaler/accumulator", "dv/unit/readout", "dv/unit/readout/items256",
    "dv/unit/readout/items768", "dv/unit/regs", "dv/unit/timing", "dv/unit/veto")}
OPT_FAST = ("-O2 --param=sccvn-max-alias-queries-per-access=50 -fno-gcse -fno-tree-pre "
            "-fno-code-hoisting -fno-tree-slp-vectorize")
OPT_SLOW = "-O0"
OPT_GLOBAL = "-O2"
PCH = "Vtb__pch.h"
# A testbench with more C++ than this is a large build. Large builds run one at a time, with all
# the jobs, and before the small ones, which share the jobs among them.
LARGE_BUILD = 5_000_000

# The time-outs of the test list are set for the simulator of the test target. Instrumented runs
# can take several times as long.
TIMEOUT_SCALE = 4
BUILD_TIMEOUT = 3600

# Warnings stay in the build log. The lint target judges them, not this one.
VERILATOR_OPTIONS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--top-module", "tb",
]
RUNTIME = re.compile(r"^verilated.*\.[od]$")


def flatten(path, lines):
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            flatten(Path(line[3:].strip()), lines)
        elif line.startswith("+timescale+"):
            lines.append("--timescale " + line[len("+timescale+"):])
        else:
            lines.append(line)
    return lines


def run_logged(command, log):
    """Runs a build step into its log and returns its status and the CPU seconds of the step and
    every process that it started. A step past its time-out is stopped with all its processes."""
    returncode, _, _, seconds = run_tests.run_command(
        shlex.join(command), dict(os.environ), log, BUILD_TIMEOUT)
    return returncode, seconds


def slug(directory):
    return str(directory).strip("/").replace("/", "_")


class Builder:
    """Verilates and compiles each testbench once. The simulator's own run-time objects are the
    same for every testbench, so they are compiled once and copied into the later builds."""

    def __init__(self, work, jobs):
        self.work = work
        self.jobs = jobs
        self.runtime = work / "build" / "runtime"
        self.runtime_lock = threading.Lock()
        self.cpu = {}
        shutil.rmtree(self.runtime, ignore_errors=True)

    def verilate(self, directory, scenarios):
        target = self.work / "build" / slug(directory)
        objects = target / "obj"
        shutil.rmtree(objects, ignore_errors=True)
        target.mkdir(parents=True, exist_ok=True)
        files = target / "files.f"
        lines = flatten(directory / "files.f", [])
        # A top-level testbench then registers only the scenarios that run here.
        if scenarios:
            lines += ["+define+GCTP_SCENARIO_SET"]
            lines += [f"+define+GCTP_SCENARIO_{name}" for name in sorted(scenarios)]
        files.write_text("\n".join(lines) + "\n")
        command = ["verilator", *VERILATOR_OPTIONS, str(CONFIG), "-f", str(files),
                   "-Mdir", str(objects)]
        with open(target / "build.log", "w") as log:
            status, seconds = run_logged(command, log)
        size = sum(path.stat().st_size for path in objects.glob("*.cpp")) if not status else 0
        self.cpu[directory] = seconds
        return status == 0, size

    def compile(self, directory, jobs):
        objects = self.work / "build" / slug(directory) / "obj"
        target = objects.parent
        fast = OPT_FAST if directory in OPTIMIZED else OPT_SLOW
        command = ["make", "-s", "-C", str(objects), "-f", "Vtb.mk", f"-j{jobs}",
                   f"OPT_FAST={fast}", f"OPT_SLOW={OPT_SLOW}", f"OPT_GLOBAL={OPT_GLOBAL}"]
        if shutil.which("ccache"):
            command.append("OBJCACHE=ccache")
        with self.runtime_lock:
            if self.runtime.is_dir():
                for path in self.runtime.iterdir():
                    shutil.copy(path, objects / path.name)
        with open(target / "build.log", "a") as log:
            status, seconds = 0, 0
            # At one level for both halves, one precompiled header serves both. The second is a
            # link to the first, which make then takes as up to date.
            if fast == OPT_SLOW:
                status, seconds = run_logged(command + [f"{PCH}.fast.gch"], log)
                if not status:
                    os.link(objects / f"{PCH}.fast.gch", objects / f"{PCH}.slow.gch")
            if not status:
                status, more = run_logged(command, log)
                seconds += more
        self.cpu[directory] = self.cpu.get(directory, 0) + seconds
        binary = objects / "Vtb"
        if status or not binary.exists():
            return None
        with self.runtime_lock:
            if not self.runtime.is_dir():
                self.runtime.mkdir()
                for path in objects.iterdir():
                    if RUNTIME.match(path.name):
                        shutil.copy(path, self.runtime / path.name)
        return binary


def run_test(test, binary, work):
    reason = run_seeds(test, binary, work)
    if reason:
        for path in (work / "data").glob(f"{test.name}.*"):
            path.unlink()
    return reason


def scenario_of(test):
    for arg in test.plusargs:
        if arg.startswith("+scenario="):
            return arg[len("+scenario="):]
    return None


def run_seeds(test, binary, work):
    """Runs the instrumented testbench alone. The model compared these scenarios in make test,
    so here a run passes on its own assertions and checks."""
    timeout = test.timeout * TIMEOUT_SCALE
    log_path = work / "logs" / f"{test.name}.log"
    data = work / "data"
    test_dir = (work / "run" / test.name).resolve()
    test_dir.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        for seed in test.seeds:
            dat = data / f"{test.name}.{seed}.dat"
            partial = data / f"{test.name}.{seed}.partial"
            plusargs = test.plusargs + [f"+test_dir={test_dir}"]
            # Every flop and memory of the whole testbench starts from a random value of the seed.
            command = " ".join([str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
                                f"+verilator+coverage+file+{partial}", *plusargs])
            returncode, text, timed_out = run_tests.run_command(
                command, dict(os.environ), log, timeout)[:3]
            reason = run_tests.check_output(text, returncode, timed_out, timeout, True)
            if reason is None and "%Error" in text:
                reason = "%Error in log"
            if reason is None and not partial.exists():
                reason = "no coverage data written"
            if reason:
                return f"seed {seed}: {reason}"
            partial.rename(dat)
    return None


def read_runs(tests):
    """The runs that line and branch coverage is taken from, as (test, seeds). Every testbench of
    the test list must be among them."""
    runs = []
    problems = []
    for number, line in enumerate(RUNS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split()
        extra = []
        while len(words) > 2 + len(extra) and words[2 + len(extra)].startswith("+"):
            extra.append(words[2 + len(extra)])
        where = f"{RUNS}:{number}"
        if len(words) < 3 + len(extra):
            problems.append(f"{where}: expected TEST SEEDS [+PLUSARG ...] REASON")
            continue
        name, seeds = words[0], [int(seed) for seed in words[1].split(",")]
        test = tests.get(name)
        if test is None or test.kind not in ("sim", "model"):
            problems.append(f"{where}: {name} is no simulation test of {TESTS}")
        elif not set(seeds) <= set(test.seeds):
            problems.append(f"{where}: seeds {words[1]} are not all CI seeds of {name}")
        else:
            if extra:
                # Plusargs of the list come after those of the test list, so they take precedence.
                test = copy.copy(test)
                test.plusargs = test.plusargs + extra
            runs.append((test, seeds))
    chosen = {test.directory for test, _ in runs}
    for test in tests.values():
        if test.kind in ("sim", "model") and test.seeds and test.directory not in chosen:
            problems.append(f"{RUNS}: testbench {test.directory} of {test.name} has no run")
            chosen.add(test.directory)
    return runs, problems


def collect_goals(tests, test_logs, goals):
    """Copies the model's cover points of every model test's CI seeds from the folders of make
    test. A missing or failed one is a problem: make test must have run, and passed, first."""
    problems = []
    for test in tests.values():
        if test.kind != "model":
            continue
        for seed in test.seeds:
            path = test_logs / test.name / f"cover.{seed}.json"
            if not path.exists():
                problems.append(f"{test.name} seed {seed}: no cover points in {path} "
                                "(run make test first)")
                continue
            run = json.loads(path.read_text())
            if not run.get("passed"):
                problems.append(f"{test.name} seed {seed}: the model failed in {path.parent}")
                continue
            (goals / f"{test.name}.{seed}.json").write_text(json.dumps(run))
    return problems


def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage in Verilator.")
    parser.add_argument("names", nargs="*", help=f"tests to run (default: the runs of {RUNS})")
    parser.add_argument("--work", default="build/coverage", type=Path)
    parser.add_argument("--test-logs", default="build/test", type=Path,
                        help="log folder of make test, which holds the model's cover points")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of earlier runs")
    options = parser.parse_args()
    work = options.work
    start = time.monotonic()

    tests = run_tests.read_tests(TESTS)
    failed = []
    if options.names:
        for name in options.names:
            if name not in tests or tests[name].kind not in ("sim", "model"):
                sys.exit(f"test {name} is no simulation test of {TESTS}")
        runs = [(tests[name], tests[name].seeds or tests[name].long_seeds)
                for name in options.names]
    else:
        runs, problems = read_runs(tests)
        for problem in problems:
            failed.append(problem)
            print(f"FAIL {problem}", flush=True)

    # MODEL COVER POINTS
    (work / "goals").mkdir(parents=True, exist_ok=True)
    for path in (work / "goals").glob("*"):
        path.unlink()
    problems = collect_goals(tests, options.test_logs, work / "goals")
    failed += problems
    for problem in problems[:5]:
        print(f"FAIL {problem}", flush=True)
    if len(problems) > 5:
        print(f"FAIL {len(problems) - 5} more runs without the model's cover points", flush=True)

    if not options.report_only:
        for folder in ("logs", "data"):
            (work / folder).mkdir(parents=True, exist_ok=True)
        # A full run starts from no data, so a run that left the list leaves no data behind.
        stale = (work / "data").glob("*") if not options.names else [
            path for test, _ in runs for path in (work / "data").glob(f"{test.name}.*")]
        for path in list(stale):
            path.unlink()
        selected = []
        for test, seeds in runs:
            if test.problem:
                failed.append(test.name)
                print(f"FAIL {test.name} ({test.problem})", flush=True)
            else:
                test.seeds = seeds
                selected.append(test)

        # VERILATION
        # All testbenches are verilated first, so that the large ones are known and built first.
        directories = sorted({test.directory for test in selected}, key=str)
        scenarios = [{scenario_of(test) for test in selected if test.directory == directory} - {None}
                     for directory in directories]
        builder = Builder(work, options.jobs)
        sizes = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            for directory, (ok, size) in zip(directories,
                                             pool.map(builder.verilate, directories, scenarios)):
                sizes[directory] = size if ok else None
                if not ok:
                    build_log = work / "build" / slug(directory) / "build.log"
                    print(f"FAIL {directory}: verilation failed (see {build_log})", flush=True)
        verilate_cpu = cpu_seconds()

        # COMPILATION AND RUNS
        # Each testbench's runs start as soon as it is compiled. Large builds take every job, one
        # at a time, ahead of the small ones, which share the jobs among them.
        by_directory = {}
        for test in selected:
            by_directory.setdefault(test.directory, []).append(test)
        large = [d for d in directories if sizes[d] is not None and sizes[d] > LARGE_BUILD]
        small = [d for d in directories if sizes[d] is not None and sizes[d] <= LARGE_BUILD]
        large.sort(key=lambda d: -sizes[d])
        print_lock = threading.Lock()

        def report(name, reason):
            with print_lock:
                if reason:
                    failed.append(name)
                    print(f"FAIL {name} ({reason})", flush=True)
                else:
                    print(f"PASS {name}", flush=True)

        def timed_compile(directory, jobs):
            began = time.monotonic()
            return builder.compile(directory, jobs), time.monotonic() - began

        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            runs = []

            def compiled(directory, binary, seconds):
                with print_lock:
                    note = f"compiled in {seconds:.0f} s ({builder.cpu[directory]:.0f} s CPU " \
                        "with the verilation)" \
                        if binary else \
                        f"compilation failed (see {work / 'build' / slug(directory) / 'build.log'})"
                    print(f"{'BUILD' if binary else 'FAIL'} {directory}: {note}", flush=True)
                for test in by_directory[directory]:
                    if binary is None:
                        report(test.name, "testbench does not build")
                    else:
                        runs.append((test, pool.submit(run_test, test, binary, work)))

            for directory in large:
                compiled(directory, *timed_compile(directory, options.jobs))
            small_jobs = {directory: pool.submit(timed_compile, directory, 1)
                          for directory in small}
            for directory, future in small_jobs.items():
                compiled(directory, *future.result())
            for directory in directories:
                if sizes[directory] is None:
                    for test in by_directory[directory]:
                        report(test.name, "testbench does not build")
            for test, future in runs:
                report(test.name, future.result())
        print(f"verilation {verilate_cpu / 60:.1f} CPU minutes; builds and runs "
              f"{(cpu_seconds() - verilate_cpu) / 60:.1f} CPU minutes", flush=True)

    # MERGE AND REPORT
    data = sorted(str(path) for path in (work / "data").glob("*.dat"))
    if not data:
        sys.exit("no coverage data")
    merged = work / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(work / "annotated"), str(merged)],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    report = subprocess.run([sys.executable, str(HERE / "report.py"), str(merged),
                             str(EXCLUSIONS), "--goals", str(work / "goals"),
                             "--runs", str(work / "data"),
                             "--plan", str(TEST_PLAN), "--out", str(work / "summary.txt")])

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(data)} runs merged; {time.monotonic() - start:.0f} s wall, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s CPU, "
          f"largest process {usage.ru_maxrss / 1024:.0f} MB")
    if failed:
        print(f"{len(failed)} failures, see the FAIL lines above")
    return 1 if failed or report.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
