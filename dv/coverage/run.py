#!/usr/bin/env python3
import argparse
import concurrent.futures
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
EXCLUSIONS = HERE / "exclusions.list"
CONFIG = HERE / "coverage.vlt"
TEST_PLAN = Path("doc/test_plan.rst")

# BUILDS
# The instrumented C++ is compiled at -O2 and its run-once code at -O0. The generated functions
# are tens of thousands of lines long, and on them most of the compile time of -O2 goes into the
# alias queries of value numbering, partial redundancy elimination, code hoisting, global CSE and
# SLP vectorization. With the queries capped and those passes left out, -O2 compiles no slower
# than -O1. A seed of a unit testbench then runs up to a third faster, and one of the top level
# about a tenth.
OPT_FAST = ("-O2 --param=sccvn-max-alias-queries-per-access=50 -fno-gcse -fno-tree-pre "
            "-fno-code-hoisting -fno-tree-slp-vectorize")
OPT_SLOW = "-O0"
OPT_GLOBAL = "-O2"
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
COVER_LINE = re.compile(r"^cover: (.*)$", re.MULTILINE)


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

    def verilate(self, directory):
        target = self.work / "build" / slug(directory)
        objects = target / "obj"
        shutil.rmtree(objects, ignore_errors=True)
        target.mkdir(parents=True, exist_ok=True)
        files = target / "files.f"
        files.write_text("\n".join(flatten(directory / "files.f", [])) + "\n")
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
        command = ["make", "-s", "-C", str(objects), "-f", "Vtb.mk", f"-j{jobs}",
                   f"OPT_FAST={OPT_FAST}", f"OPT_SLOW={OPT_SLOW}", f"OPT_GLOBAL={OPT_GLOBAL}"]
        if shutil.which("ccache"):
            command.append("OBJCACHE=ccache")
        with self.runtime_lock:
            if self.runtime.is_dir():
                for path in self.runtime.iterdir():
                    shutil.copy(path, objects / path.name)
        with open(target / "build.log", "a") as log:
            status, seconds = run_logged(command, log)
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
        for folder in ("data", "goals"):
            for path in (work / folder).glob(f"{test.name}.*"):
                path.unlink()
    return reason


def scenario_of(test):
    for arg in test.plusargs:
        if arg.startswith("+scenario="):
            return arg[len("+scenario="):]
    return None


def run_seeds(test, binary, work):
    timeout = test.timeout * TIMEOUT_SCALE
    log_path = work / "logs" / f"{test.name}.log"
    data = work / "data"
    test_dir = (work / "run" / test.name).resolve()
    test_dir.mkdir(parents=True, exist_ok=True)
    script = test.directory / "run.sh"
    with open(log_path, "w") as log:
        for seed in test.seeds:
            dat = data / f"{test.name}.{seed}.dat"
            partial = data / f"{test.name}.{seed}.partial"
            plusargs = test.plusargs + [f"+test_dir={test_dir}"]
            environment = dict(os.environ)
            environment.update(files=str(test.directory / "files.f"), seed=str(seed),
                               plusargs=" ".join(plusargs))
            # Every flop and memory of the whole testbench starts from a random value of the seed.
            command = " ".join([str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
                                f"+verilator+coverage+file+{partial}", *plusargs])
            returncode, text, timed_out = run_tests.run_command(
                command, environment, log, timeout)[:3]
            reason = run_tests.check_output(text, returncode, timed_out, timeout,
                                            test.kind == "sim")
            if reason is None and "%Error" in text:
                reason = "%Error in log"
            if reason is None and not partial.exists():
                reason = "no coverage data written"
            if reason is None and test.kind == "model":
                returncode, text, timed_out = run_tests.run_command(
                    f"bash {script} {test_dir} {seed}", environment, log, timeout)[:3]
                reason = run_tests.check_output(text, returncode, timed_out, timeout, True)
                if reason:
                    reason = "model: " + reason
                else:
                    found = COVER_LINE.findall(text)
                    if len(found) != 1:
                        reason = "model: no single cover line"
                    else:
                        counts = {}
                        for item in filter(None, found[0].split(", ")):
                            name, _, value = item.partition("=")
                            counts[name] = int(value)
                        goals = work / "goals" / f"{test.name}.{seed}.json"
                        goals.write_text(json.dumps({"test": test.name,
                                                     "scenario": scenario_of(test),
                                                     "cover": counts}))
            if reason:
                return f"seed {seed}: {reason}"
            partial.rename(dat)
    return None


def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage in Verilator.")
    parser.add_argument("names", nargs="*", help="tests to run (default: every sim and model test)")
    parser.add_argument("--work", default="build/coverage", type=Path)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of earlier runs")
    options = parser.parse_args()
    work = options.work
    start = time.monotonic()

    tests = run_tests.read_tests(TESTS)
    for name in options.names:
        if name not in tests:
            sys.exit(f"test {name} is not registered in {TESTS}")
    selected = [tests[name] for name in (options.names or tests)]
    selected = [test for test in selected if test.kind in ("sim", "model") and
                (test.seeds or options.names)]
    failed = []

    if not options.report_only:
        for folder in ("logs", "data", "goals"):
            (work / folder).mkdir(parents=True, exist_ok=True)
        # A full run starts from no data, so a test that left the list leaves no data behind.
        for folder in ("data", "goals"):
            stale = (work / folder).glob("*") if not options.names else [
                path for test in selected for path in (work / folder).glob(f"{test.name}.*")]
            for path in list(stale):
                path.unlink()
        problems = [test for test in selected if test.problem]
        for test in problems:
            failed.append(test.name)
            print(f"FAIL {test.name} ({test.problem})", flush=True)
        selected = [test for test in selected if not test.problem]
        for test in selected:
            if not test.seeds:
                test.seeds = test.long_seeds

        # VERILATION
        # All testbenches are verilated first, so that the large ones are known and built first.
        directories = sorted({test.directory for test in selected}, key=str)
        builder = Builder(work, options.jobs)
        sizes = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            for directory, (ok, size) in zip(directories,
                                             pool.map(builder.verilate, directories)):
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
                             "--plan", str(TEST_PLAN), "--out", str(work / "summary.txt")])

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(data)} runs merged; {time.monotonic() - start:.0f} s wall, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s CPU, "
          f"largest process {usage.ru_maxrss / 1024:.0f} MB")
    if failed:
        print("failed tests, not counted: " + ", ".join(sorted(failed)))
    return 1 if failed or report.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
