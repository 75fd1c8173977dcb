#!/usr/bin/env python3
import argparse
import contextlib
import copy
import heapq
import itertools
import json
import os
import re
import resource
import select
import shlex
import shutil
import signal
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
# about a tenth of its compile time. The builds below run longer, and their fast code is compiled
# at -O1 or -O2, which take two to three times as long as -O0 to compile and run these testbenches
# five to twenty times as fast. The counter engine's and the stand-alone testbenches took less CPU
# time, build and runs together, at -O2, and the others at -O1. The generated functions are tens of
# thousands of lines long, and on them most of the compile time of -O2 goes into the alias queries
# of value numbering, partial redundancy elimination, code hoisting, global CSE and SLP
# vectorization, so those are capped or left out.
OPT_O1 = "-O1"
OPT_O2 = ("-O2 --param=sccvn-max-alias-queries-per-access=50 -fno-gcse -fno-tree-pre "
          "-fno-code-hoisting -fno-tree-slp-vectorize")
OPTIMIZED = {Path(name): level for name, level in (
    ("dv/standalone", OPT_O2), ("dv/unit/aligner", OPT_O1), ("dv/unit/bunch_group", OPT_O1),
    ("dv/unit/counters", OPT_O2), ("dv/unit/counters/small", OPT_O1),
    ("dv/unit/histogram/small", OPT_O1), ("dv/unit/matrix", OPT_O1),
    ("dv/unit/prescaler/accumulator", OPT_O1), ("dv/unit/readout", OPT_O1),
    ("dv/unit/readout/items256", OPT_O1), ("dv/unit/readout/items768", OPT_O1),
    ("dv/unit/regs", OPT_O1), ("dv/unit/timing", OPT_O1), ("dv/unit/veto", OPT_O1))}
OPT_SLOW = "-O0"
OPT_GLOBAL = "-O2"
PCH = "Vtb__pch.h"
# The testbenches below are built with user coverage alone. Their runs reach no line or branch point
# of rtl/ that the other runs miss, and line coverage makes up much of their C++: a third of the
# compile time and two fifths of the run time of the full-size central testbench, whose C++ is the
# largest by far. They stay in the list for their assertions and their cover properties. A change
# that moves a file's figure can make one of them needed again.
USER_COVERAGE_ONLY = {Path("dv/top"), Path("dv/top/standalone"), Path("dv/unit/prescaler"),
                      Path("formal/core")}
# A testbench with less C++ than this is compiled as one unit, at the level of its fast code and
# without the precompiled header, which costs more than it saves on a few files. At -O0 the limit
# is higher: one unit of 27 to 34 MB took a quarter less CPU time than its files compiled apart with
# the header, and about as long on the clock.
SMALL_BUILD = 5_000_000
SMALL_SLOW_BUILD = 40_000_000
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


def run_make(command, log, jobs):
    """Runs make as a client of the job server, so that its compilers share the jobs of the whole
    target. Returns the status and the CPU seconds of make and every process that it started."""
    log.write(f"$ {shlex.join(command)}\n")
    log.flush()
    start = time.monotonic()
    environment = dict(os.environ)
    environment["MAKEFLAGS"] = f"-j --jobserver-auth={jobs.read_fd},{jobs.write_fd}"
    # A cold cache costs a preprocessor run per file in ccache's default mode, and none in its
    # depend mode, which takes the dependencies from the compiler's -MMD output instead.
    environment["CCACHE_DEPEND"] = "1"
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=environment,
                               pass_fds=(jobs.read_fd, jobs.write_fd), start_new_session=True)
    timer = threading.Timer(BUILD_TIMEOUT, os.killpg, (process.pid, signal.SIGKILL))
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    log.write(f"# exit {returncode}, {time.monotonic() - start:.1f} s, {seconds:.1f} s CPU\n")
    return returncode, seconds


class Jobs:
    """A make job server of as many tokens as jobs. Every step of the target holds one token while
    it runs, and the compilers that make starts take the others, so the cores stay busy without
    running more than the jobs at once. A free token goes to the ready step of the highest
    priority, which is the earliest place in the runs list. While the compilers of a large
    testbench run, the steps that come after it in the list wait, so that they get the cores first
    and its runs start early."""

    def __init__(self, jobs):
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * jobs)
        self.ready = []
        self.order = itertools.count()
        self.open = 0
        self.compiling = []
        self.condition = threading.Condition()

    def add(self, priority, step, *args):
        with self.condition:
            heapq.heappush(self.ready, (priority, next(self.order), step, args))
            self.open += 1
            self.condition.notify_all()

    def eligible(self):
        return self.ready and (not self.compiling or self.ready[0][0] < min(self.compiling))

    def run(self):
        """Starts the ready steps until every step, and those that they added, has ended."""
        while True:
            with self.condition:
                while not self.eligible() and self.open:
                    self.condition.wait()
                if not self.open:
                    return
            token = self.take()
            with self.condition:
                _, _, step, args = heapq.heappop(self.ready)
            threading.Thread(target=self.finish, args=(token, step, args)).start()

    @contextlib.contextmanager
    def first(self, priority):
        """Holds back the steps after priority while the compilers of a testbench run."""
        with self.condition:
            self.compiling.append(priority)
        try:
            yield
        finally:
            with self.condition:
                self.compiling.remove(priority)
                self.condition.notify_all()

    def take(self):
        # Make sets the pipe to non-blocking, so a token is waited for here.
        while True:
            select.select([self.read_fd], [], [])
            try:
                return os.read(self.read_fd, 1)
            except BlockingIOError:
                continue

    def finish(self, token, step, args):
        try:
            step(*args)
        finally:
            os.write(self.write_fd, token)
            with self.condition:
                self.open -= 1
                self.condition.notify_all()


def slug(directory):
    return str(directory).strip("/").replace("/", "_")


class Builder:
    """Verilates and compiles each testbench once. The simulator's own run-time objects are the
    same for every testbench, so they are compiled once and copied into the later builds."""

    def __init__(self, work):
        self.work = work
        self.runtime = work / "build" / "runtime"
        self.runtime_lock = threading.Lock()
        self.cpu = {}
        self.verilate_cpu = {}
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
        options = [option for option in VERILATOR_OPTIONS
                   if option != "--coverage-line" or directory not in USER_COVERAGE_ONLY]
        command = ["verilator", *options, str(CONFIG), "-f", str(files), "-Mdir", str(objects)]
        with open(target / "build.log", "w") as log:
            status, seconds = run_logged(command, log)
        size = sum(path.stat().st_size for path in objects.glob("*.cpp")) if not status else 0
        self.cpu[directory] = seconds
        self.verilate_cpu[directory] = seconds
        return status == 0, size

    def runtime_objects(self, objects):
        """The simulator's run-time objects that the build links, from its class list."""
        text = (objects / "Vtb_classes.mk").read_text().replace("\\\n", " ")
        names = []
        for line in text.splitlines():
            words = line.split()
            if words[:2] in (["VM_GLOBAL_FAST", "+="], ["VM_GLOBAL_SLOW", "+="]):
                names += [f"{name}.o" for name in words[2:]]
        return names

    def compile(self, directory, size, jobs, priority):
        objects = self.work / "build" / slug(directory) / "obj"
        target = objects.parent
        fast = OPTIMIZED.get(directory, OPT_SLOW)
        one_unit = size < (SMALL_SLOW_BUILD if fast == OPT_SLOW else SMALL_BUILD)
        command = ["make", "-s", "-C", str(objects), "-f", "Vtb.mk", f"OPT_FAST={fast}",
                   f"OPT_SLOW={OPT_SLOW}", f"OPT_GLOBAL={OPT_GLOBAL}"]
        if shutil.which("ccache"):
            command.append("OBJCACHE=ccache")
        if one_unit:
            command.append("VM_PARALLEL_BUILDS=0")
        status, seconds = 0, 0
        with open(target / "build.log", "a") as log:
            with self.runtime_lock:
                if not self.runtime.is_dir():
                    names = self.runtime_objects(objects)
                    status, seconds = run_make(command + names, log, jobs)
                    if not status:
                        self.runtime.mkdir()
                        for name in names:
                            for path in objects.glob(name[:-2] + ".[od]"):
                                shutil.copy(path, self.runtime / path.name)
                else:
                    for path in self.runtime.iterdir():
                        shutil.copy(path, objects / path.name)
            # At one level for both halves, one precompiled header serves both. The second is a
            # link to the first, which make then takes as up to date.
            if not status and fast == OPT_SLOW and not one_unit:
                status, more = run_make(command + [f"{PCH}.fast.gch"], log, jobs)
                seconds += more
                if not status:
                    os.link(objects / f"{PCH}.fast.gch", objects / f"{PCH}.slow.gch")
            if not status:
                with jobs.first(priority) if not one_unit else contextlib.nullcontext():
                    status, more = run_make(command, log, jobs)
                seconds += more
        self.cpu[directory] = self.cpu.get(directory, 0) + seconds
        binary = objects / "Vtb"
        if status or not binary.exists():
            return None
        return binary


def run_test(test, binary, work):
    reason, seconds = run_seeds(test, binary, work)
    if reason:
        for path in (work / "data").glob(f"{test.name}.*"):
            path.unlink()
    return reason, seconds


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
    seconds = 0
    with open(log_path, "w") as log:
        for seed in test.seeds:
            dat = data / f"{test.name}.{seed}.dat"
            partial = data / f"{test.name}.{seed}.partial"
            plusargs = test.plusargs + [f"+test_dir={test_dir}"]
            # Every flop and memory of the whole testbench starts from a random value of the seed.
            command = " ".join([str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
                                f"+verilator+coverage+file+{partial}", *plusargs])
            returncode, text, timed_out, cpu = run_tests.run_command(
                command, dict(os.environ), log, timeout)
            seconds += cpu
            reason = run_tests.check_output(text, returncode, timed_out, timeout, True)
            if reason is None and "%Error" in text:
                reason = "%Error in log"
            if reason is None and not partial.exists():
                reason = "no coverage data written"
            if reason:
                return f"seed {seed}: {reason}", seconds
            partial.rename(dat)
    return None, seconds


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

        # VERILATION, COMPILATION AND RUNS
        # Each testbench is compiled as soon as it is verilated, and its runs start as soon as it
        # is compiled. The list is ordered by cost, so the long chains start first.
        directories = list(dict.fromkeys(test.directory for test in selected))
        by_directory = {directory: [test for test in selected if test.directory == directory]
                        for directory in directories}
        rank = {test.name: number for number, test in enumerate(selected)}
        builder = Builder(work)
        jobs = Jobs(options.jobs)
        print_lock = threading.Lock()
        run_cpu = {}

        def report(name, reason):
            with print_lock:
                if reason:
                    failed.append(name)
                    print(f"FAIL {name} ({reason})", flush=True)
                else:
                    print(f"PASS {name}", flush=True)

        def run_step(test, binary):
            try:
                reason, run_cpu[test.name] = run_test(test, binary, work)
            except Exception as error:
                reason = f"run stopped: {error}"
            report(test.name, reason)

        def compile_step(directory, size):
            began = time.monotonic()
            try:
                binary = builder.compile(directory, size, jobs,
                                         rank[by_directory[directory][0].name])
            except Exception as error:
                print(f"FAIL {directory}: {error}", flush=True)
                binary = None
            build_log = work / "build" / slug(directory) / "build.log"
            with print_lock:
                if binary:
                    print(f"BUILD {directory}: compiled in {time.monotonic() - began:.0f} s "
                          f"({builder.cpu[directory]:.0f} s CPU with the verilation)", flush=True)
                else:
                    print(f"FAIL {directory}: compilation failed (see {build_log})", flush=True)
            for test in by_directory[directory]:
                if binary is None:
                    report(test.name, "testbench does not build")
                else:
                    jobs.add(rank[test.name], run_step, test, binary)

        def verilate_step(directory):
            scenarios = {scenario_of(test) for test in by_directory[directory]} - {None}
            try:
                ok, size = builder.verilate(directory, scenarios)
            except Exception as error:
                print(f"FAIL {directory}: {error}", flush=True)
                ok, size = False, 0
            if ok:
                jobs.add(rank[by_directory[directory][0].name], compile_step, directory, size)
            else:
                build_log = work / "build" / slug(directory) / "build.log"
                print(f"FAIL {directory}: verilation failed (see {build_log})", flush=True)
                for test in by_directory[directory]:
                    report(test.name, "testbench does not build")

        for directory in directories:
            jobs.add(rank[by_directory[directory][0].name], verilate_step, directory)
        jobs.run()
        build_cpu = sum(builder.cpu.values())
        print(f"builds {build_cpu / 60:.1f} CPU minutes (verilation "
              f"{sum(builder.verilate_cpu.values()) / 60:.1f}); runs "
              f"{sum(run_cpu.values()) / 60:.1f} CPU minutes", flush=True)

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
