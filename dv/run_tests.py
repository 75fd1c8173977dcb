#!/usr/bin/env python3
import argparse
import concurrent.futures
import itertools
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

KINDS = ("sim", "model", "script")
DEFAULT_TIMEOUT = 600
BAD_WORDS = re.compile(r"\b(ERROR|FATAL)\b")


class Test:
    def __init__(self, name, kind, directory, args):
        self.name = name
        self.kind = kind
        self.directory = Path(directory)
        self.seeds = []
        self.long_seeds = []
        self.timeout = DEFAULT_TIMEOUT
        self.plusargs = []
        self.dut = None
        self.problem = None
        if kind not in KINDS:
            self.problem = f"unknown kind {kind}"
        for arg in args:
            if arg.startswith("seed="):
                self.seeds = [int(seed) for seed in arg[5:].split(",") if seed]
            elif arg.startswith("long="):
                self.long_seeds = [int(seed) for seed in arg[5:].split(",") if seed]
            elif arg.startswith("timeout="):
                self.timeout = int(arg[8:])
            elif arg.startswith("dut="):
                self.dut = arg[4:]
            elif arg.startswith("+"):
                self.plusargs.append(arg)
            else:
                self.problem = f"unknown argument {arg}"
        if kind == "script" and not self.seeds:
            self.seeds = [1]
        if not self.seeds and not self.long_seeds and self.problem is None:
            self.problem = "no seed given"
        if set(self.seeds) & set(self.long_seeds) and self.problem is None:
            self.problem = "a seed is listed in both seed= and long="

    def seeds_to_run(self, long_run):
        """A test of the long run alone runs its long seeds when it is named."""
        if long_run or not self.seeds:
            return self.seeds + self.long_seeds
        return self.seeds


def source_files(files, defines):
    """The sources of a file list, with the +define+ names it sets."""
    sources = []
    for line in Path(files).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            sources += source_files(line[3:].strip(), defines)
        elif line.startswith("+define+"):
            defines.add(line[len("+define+"):].split("=", 1)[0])
        elif line and not line.startswith(("+", "-")):
            sources.append(Path(line))
    return sources


def find_dut(test):
    """The module of the design under test, which starts from a random state: the dut= field, or
    else the module of the testbench's instance named dut. Returns (module, problem)."""
    defines = set()
    try:
        sources = source_files(test.directory / "files.f", defines)
        texts = {path: path.read_text(errors="replace") for path in sources}
    except OSError as error:
        return None, f"cannot read the file list: {error}"
    modules = set()
    for text in texts.values():
        modules.update(re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE))
    name = test.dut
    if name is None:
        found = set()
        for path, text in texts.items():
            if path.parts[0] == "rtl":
                continue
            for match in re.finditer(r"(`?\w+)\s*(?:#\s*\((?:[^;]*?)\))?\s*\bdut\s*\(", text):
                word = match.group(1)
                if word.startswith("`"):
                    # A macro names one of several tops. Take the one the file list holds.
                    found.update(re.findall(rf"`define\s+{word[1:]}\s+(\w+)", text))
                else:
                    found.add(word)
        found &= modules
        if len(found) != 1:
            return None, "no single instance named dut in the testbench; give dut= in the test list"
        name = found.pop()
    if name not in modules:
        return None, f"module {name} of dut= is not in the file list"
    return name, None


def read_table(path, columns):
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < columns:
            sys.exit(f"{path}:{number}: expected at least {columns} fields")
        rows.append(words)
    return rows


def read_tests(path):
    tests = {}
    for words in read_table(path, 3):
        name, kind, directory, args = words[0], words[1], words[2], words[3:]
        if name in tests:
            sys.exit(f"{path}: test {name} registered twice")
        tests[name] = Test(name, kind, directory, args)
    return tests


def read_known(path):
    known = {}
    for words in read_table(path, 2):
        known[words[0]] = " ".join(words[1:])
    return known


def run_command(command, environment, log, timeout):
    """Runs command and logs its output. Returns (returncode, text, timed_out, CPU seconds)."""
    log.write(f"$ {command}\n")
    log.flush()
    start = time.monotonic()
    process = subprocess.Popen(
        ["bash", "-c", command],
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        env=environment,
        start_new_session=True,
    )
    expired = threading.Event()

    def kill():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, kill)
    timer.start()
    output = process.stdout.read()
    process.stdout.close()
    # wait4 gives the CPU time of the command and everything it waited for.
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    text = output.decode(errors="replace")
    log.write(text)
    log.write(
        f"# exit {process.returncode}, {time.monotonic() - start:.1f} s, {cpu:.1f} s CPU\n"
    )
    return process.returncode, text, expired.is_set(), cpu


def check_output(text, returncode, timed_out, timeout, need_pass):
    if timed_out:
        return f"time-out after {timeout} s"
    if returncode != 0:
        return f"exit {returncode}"
    bad = BAD_WORDS.search(text)
    if bad:
        return f"{bad.group(1)} in log"
    if need_pass and not re.search(r"^TEST PASSED\s*$", text, re.MULTILINE):
        return "no TEST PASSED"
    return None


def pin_worker():
    """Holds the calling worker thread to a CPU of its own, and with it every process the thread
    starts. A simulation runs a second thread that mostly waits for the first, and unpinned it
    takes a CPU of its own, which doubles the CPU time and saves little wall time. The first CPU
    depends on the process number, so that runners started side by side do not all share one."""
    with PIN_LOCK:
        number = next(PIN_NUMBERS)
    cpus = sorted(os.sched_getaffinity(0))
    os.sched_setaffinity(0, {cpus[(os.getpid() + number) % len(cpus)]})


PIN_NUMBERS = itertools.count()
PIN_LOCK = threading.Lock()


def run_test(test, log_dir, sim_command, long_run):
    """Returns (reason or None, CPU seconds)."""
    log_path = log_dir / f"{test.name}.log"
    work = log_dir / test.name
    work.mkdir(parents=True, exist_ok=True)
    # The coverage target counts the model's cover points of the last run alone.
    for path in work.glob("cover.*.json"):
        path.unlink()
    cpu = 0.0
    with open(log_path, "w") as log:
        if test.problem:
            log.write(f"{test.problem}\n")
            return test.problem, cpu
        if test.kind == "script":
            returncode, text, timed_out, used = run_command(
                f"{sys.executable} {test.directory}", dict(os.environ), log, test.timeout
            )
            return check_output(text, returncode, timed_out, test.timeout, True), used
        files = test.directory / "files.f"
        if not files.exists():
            log.write(f"{files} is missing\n")
            return f"{files} is missing", cpu
        dut, problem = find_dut(test)
        if problem:
            log.write(f"{problem}\n")
            return problem, cpu
        script = test.directory / "run.sh"
        if test.kind == "model" and not script.exists():
            log.write(f"{script} is missing\n")
            return f"{script} is missing", cpu
        for seed in test.seeds_to_run(long_run):
            environment = dict(os.environ)
            environment.update(
                files=str(files),
                seed=str(seed),
                plusargs=" ".join(test.plusargs + [f"+test_dir={work}"]),
                dut=dut,
            )
            log.write(
                f"# {test.name}: files={files} seed={seed} dut={dut} "
                f"plusargs={environment['plusargs']}\n"
            )
            returncode, text, timed_out, used = run_command(
                sim_command, environment, log, test.timeout
            )
            cpu += used
            reason = check_output(
                text, returncode, timed_out, test.timeout, test.kind == "sim"
            )
            if reason:
                return f"seed {seed}: {reason}", cpu
            if test.kind == "model":
                returncode, text, timed_out, used = run_command(
                    f"bash {script} {work} {seed}", environment, log, test.timeout
                )
                cpu += used
                reason = check_output(text, returncode, timed_out, test.timeout, True)
                if reason:
                    return f"seed {seed}, model: {reason}", cpu
    return None, cpu


def main():
    parser = argparse.ArgumentParser(description="Run registered tests.")
    parser.add_argument("names", nargs="*", help="tests to run (default: all)")
    parser.add_argument("--logs", default="build/test", help="log folder")
    parser.add_argument("--tests", default="dv/tests.list", type=Path)
    parser.add_argument("--known", default="dv/known_failures.list", type=Path)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument(
        "--long", action="store_true", help="also run the seeds that only the long run takes"
    )
    options = parser.parse_args()

    sim_command = os.environ.get("SIM_RUN")
    if not sim_command:
        sys.exit("SIM_RUN is not set; run the tests through make")

    tests = read_tests(options.tests)
    known = read_known(options.known)
    for name in options.names:
        if name not in tests:
            sys.exit(f"test {name} is not registered in {options.tests}")
    if options.names:
        selected = [tests[name] for name in options.names]
    else:
        selected = [test for test in tests.values() if options.long or test.seeds or test.problem]
    if not selected:
        print("no tests registered")
        print("0 passed, 1 failed")
        return 1

    # Top-level tests take most of the time, so they start first.
    selected.sort(key=lambda test: test.kind != "model")

    log_dir = Path(options.logs)
    log_dir.mkdir(parents=True, exist_ok=True)
    passed = []
    failed = []
    known_failed = []
    cpu_total = 0.0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(
        max_workers=options.jobs, initializer=pin_worker
    ) as pool:
        futures = {
            pool.submit(run_test, test, log_dir, sim_command, options.long): test
            for test in selected
        }
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            reason, cpu = future.result()
            cpu_total += cpu
            if reason is None:
                passed.append(test.name)
                note = " (listed as a known failure)" if test.name in known else ""
                print(f"PASS {test.name}{note} ({cpu:.0f} s CPU)", flush=True)
            elif test.name in known:
                known_failed.append(test.name)
                print(f"KNOWN-FAIL {test.name} ({reason}, {cpu:.0f} s CPU)", flush=True)
            else:
                failed.append(test.name)
                print(f"FAIL {test.name} ({reason}, {cpu:.0f} s CPU)", flush=True)

    if known_failed:
        listed = ", ".join(f"{name} ({known[name]})" for name in sorted(known_failed))
        print(f"known failures: {listed}")
    print(
        f"{cpu_total / 60:.1f} CPU minutes in {(time.monotonic() - start) / 60:.1f} minutes "
        f"on {options.jobs} jobs"
    )
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
