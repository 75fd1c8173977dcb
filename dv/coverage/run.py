#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

HERE = Path(__file__).resolve().parent
TESTS = Path("dv/tests.list")
EXCLUSIONS = HERE / "exclusions.list"
CONFIG = HERE / "coverage.vlt"

OPTIMIZE = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# The scenario tasks of the top-level testbench are inlined into one coroutine of several hundred
# thousand lines, which the compiler cannot optimize in reasonable time and memory. A build with a
# source file that large is compiled unoptimized, and its runs are slower.
LARGE_SOURCE = 20_000_000
UNOPTIMIZED = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# The time-outs of the test list are set for the simulator of the test target. Instrumented and
# partly unoptimized runs take several times as long.
TIMEOUT_SCALE = 6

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


def slug(directory):
    return str(directory).strip("/").replace("/", "_")


def build(directory, work, jobs):
    target = work / "build" / slug(directory)
    objects = target / "obj"
    runtime = work / "build" / "runtime"
    target.mkdir(parents=True, exist_ok=True)
    files = target / "files.f"
    files.write_text("\n".join(flatten(directory / "files.f", [])) + "\n")
    start = time.monotonic()
    with open(target / "build.log", "w") as log:
        for command in (["verilator", *VERILATOR_OPTIONS, str(CONFIG), "-f", str(files),
                         "-Mdir", str(objects)],
                        ["make", "-s", "-C", str(objects), "-f", "Vtb.mk", f"-j{jobs}"]):
            if command[0] == "make":
                largest = max(path.stat().st_size for path in objects.glob("*.cpp"))
                command += UNOPTIMIZED if largest > LARGE_SOURCE else OPTIMIZE
            if command[0] == "make" and runtime.is_dir():
                # Every testbench is built with the same options, so the simulator's own run-time
                # objects are compiled once and copied in.
                for path in runtime.iterdir():
                    shutil.copy(path, objects / path.name)
            log.write("$ " + " ".join(command) + "\n")
            log.flush()
            if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode:
                return None, f"build failed (see {target / 'build.log'})"
    binary = objects / "Vtb"
    if not binary.exists():
        return None, f"build failed (see {target / 'build.log'})"
    if not runtime.is_dir():
        runtime.mkdir()
        for path in objects.iterdir():
            if RUNTIME.match(path.name):
                shutil.copy(path, runtime / path.name)
    return binary, f"built in {time.monotonic() - start:.0f} s"


def run_test(test, binary, work):
    reason = run_seeds(test, binary, work)
    if reason:
        for path in (work / "data").glob(f"{test.name}.*"):
            path.unlink()
    return reason


def run_seeds(test, binary, work):
    timeout = test.timeout * TIMEOUT_SCALE
    log_path = work / "logs" / f"{test.name}.log"
    data = work / "data"
    test_dir = work / "run" / test.name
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
            command = " ".join([str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
                                f"+verilator+coverage+file+{partial}", *plusargs])
            returncode, text, timed_out = run_tests.run_command(
                command, environment, log, timeout)[:3]
            reason = run_tests.check_output(text, returncode, timed_out, timeout,
                                            test.kind == "sim")
            if reason is None and "%Error" in text:
                reason = "%Error in log"
            if reason is None and test.kind == "model":
                returncode, text, timed_out = run_tests.run_command(
                    f"bash {script} {test_dir} {seed}", environment, log, timeout)[:3]
                reason = run_tests.check_output(text, returncode, timed_out, timeout, True)
                if reason:
                    reason = "model: " + reason
            if reason:
                return f"seed {seed}: {reason}"
            partial.rename(dat)
    return None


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
    selected = [test for test in selected if test.kind in ("sim", "model")]
    failed = []

    if not options.report_only:
        for folder in ("logs", "data"):
            (work / folder).mkdir(parents=True, exist_ok=True)
        # A full run starts from no data, so a test that left the list leaves no data behind.
        stale = (work / "data").glob("*") if not options.names else [
            path for test in selected for path in (work / "data").glob(f"{test.name}.*")]
        for path in list(stale):
            path.unlink()
        shutil.rmtree(work / "build" / "runtime", ignore_errors=True)
        problems = [test for test in selected if test.problem]
        for test in problems:
            failed.append(test.name)
            print(f"FAIL {test.name} ({test.problem})", flush=True)
        selected = [test for test in selected if not test.problem]

        # BUILDS
        directories = sorted({test.directory for test in selected})
        binaries = {}
        for directory in directories:
            binary, note = build(directory, work, options.jobs)
            binaries[directory] = binary
            print(f"{'BUILD' if binary else 'FAIL'} {directory}: {note}", flush=True)

        # RUNS
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            futures = {}
            for test in selected:
                binary = binaries[test.directory]
                if binary is None:
                    failed.append(test.name)
                    print(f"FAIL {test.name} (testbench does not build)", flush=True)
                    continue
                futures[pool.submit(run_test, test, binary, work)] = test
            for future in concurrent.futures.as_completed(futures):
                test = futures[future]
                reason = future.result()
                if reason:
                    failed.append(test.name)
                    print(f"FAIL {test.name} ({reason})", flush=True)
                else:
                    print(f"PASS {test.name}", flush=True)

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
                             str(EXCLUSIONS), "--out", str(work / "summary.txt")])

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(data)} runs merged; {time.monotonic() - start:.0f} s wall, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s CPU, "
          f"largest process {usage.ru_maxrss / 1024:.0f} MB")
    if failed:
        print("failed tests, not counted: " + ", ".join(sorted(failed)))
    return 1 if failed or report.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
