#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

import prove

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

TABLE = Path("dv/mutants/mutants.tsv")
READY = Path("dv/mutants/units_ready.list")
WAIVERS = Path("dv/mutants/waivers.list")
TESTS = Path("dv/tests.list")
WORK = Path("build/mutants")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]
MAX_WAIVERS = 2
COPIED_IGNORE = shutil.ignore_patterns(".git", "build", "__pycache__", "obj_dir")

# A line that fails the test whatever follows it. The top-level testbench counts every TB_ERROR
# line and ends with an error when the count is not zero, so a run stops at the first one too.
FAILING_LINE = re.compile(r"\b(ERROR|FATAL)\b|^TB_ERROR\b")
LONGEST_REASON = 200


def read_words(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                rows.append(words)
    return rows


def read_table():
    if not TABLE.exists():
        sys.exit(f"{TABLE} is missing")
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"{TABLE}: the header must be {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{TABLE}:{number}: expected {len(COLUMNS)} fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in Path(".").iterdir():
        if entry.name in (".git", "build"):
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name, ignore=COPIED_IGNORE)
        else:
            shutil.copy2(entry, target / entry.name)


def apply_mutant(row, root):
    """Returns a problem, or None once the line is changed."""
    path = root / row["file"]
    if not path.exists():
        return "line gone (no file)"
    lines = path.read_text().splitlines(keepends=True)
    line = int(row["line"])
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    # The line may have moved since the draw: take the nearest copy of it.
    index = min(matches, key=lambda candidate: abs(candidate + 1 - line))
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def build_check(root, files, log):
    environment = dict(os.environ, files=files)
    result = subprocess.run(
        ["bash", "-c", os.environ["SIM_BUILD"]],
        cwd=root,
        env=environment,
        capture_output=True,
        text=True,
    )
    log.write_text(result.stdout + result.stderr)
    return result.returncode == 0


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_command(command, root, environment, log, timeout, stop_early):
    """Runs command in root. Returns (returncode, text, timed_out, failing line or None, CPU
    seconds)."""
    log.write(f"$ {command}\n")
    log.flush()
    start = time.monotonic()
    process = subprocess.Popen(
        ["bash", "-c", command],
        cwd=root,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        env=environment,
        start_new_session=True,
    )
    timer = threading.Timer(timeout, stop, (process,))
    timer.start()
    lines = []
    failing = None
    for raw in process.stdout:
        line = raw.decode(errors="replace")
        lines.append(line)
        log.write(line)
        if stop_early and FAILING_LINE.search(line):
            failing = line.strip()
            stop(process)
            break
    process.stdout.close()
    # wait4 gives the CPU time of the command and everything it waited for.
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    timer.cancel()
    cpu = usage.ru_utime + usage.ru_stime
    timed_out = failing is None and time.monotonic() - start >= timeout
    log.write(f"# exit {process.returncode}, {time.monotonic() - start:.1f} s, {cpu:.1f} s CPU\n")
    return process.returncode, "".join(lines), timed_out, failing, cpu


def run_seed(root, test, seed, log_dir, stop_early):
    """Runs one seed of a registered test in root. Returns (None or the reason it failed, CPU
    seconds)."""
    work = (log_dir / f"{test.name}_{seed}").resolve()
    work.mkdir(parents=True, exist_ok=True)
    files = test.directory / "files.f"
    if not (root / files).exists():
        return f"{files} is missing", 0.0
    # The design starts from a random state, as in the test run.
    dut, problem = run_tests.find_dut(test)
    if problem:
        return problem, 0.0
    environment = dict(os.environ)
    environment.update(
        files=str(files),
        seed=str(seed),
        plusargs=" ".join(test.plusargs + [f"+test_dir={work}"]),
        dut=dut,
    )
    with open(log_dir / f"{test.name}_{seed}.log", "w") as log:
        returncode, text, timed_out, failing, cpu = run_command(
            os.environ["SIM_RUN"], root, environment, log, test.timeout, stop_early
        )
        if failing:
            return f"seed {seed}: {failing[:LONGEST_REASON]}", cpu
        reason = run_tests.check_output(
            text, returncode, timed_out, test.timeout, test.kind == "sim"
        )
        if reason:
            return f"seed {seed}: {reason}", cpu
        if test.kind == "model":
            command = f"bash {test.directory / 'run.sh'} {work} {seed}"
            returncode, text, timed_out, failing, used = run_command(
                command, root, environment, log, test.timeout, False
            )
            cpu += used
            reason = run_tests.check_output(text, returncode, timed_out, test.timeout, True)
            if reason:
                return f"seed {seed}, model: {reason}", cpu
    return None, cpu


def run_mutant(row, test):
    """Runs the seeds of the mutant's test in order and stops at the first that fails. Returns
    (status, reason, killing seed or None, CPU seconds of the runs)."""
    root = WORK / row["id"]
    copy_tree(root)
    problem = apply_mutant(row, root)
    if problem:
        return "LINE-GONE", problem, None, 0.0
    if not build_check(root, str(test.directory / "files.f"), root / "build.log"):
        return "BUILD-ERROR", f"see {root / 'build.log'}", None, 0.0
    log_dir = root / "log"
    log_dir.mkdir()
    cpu = 0.0
    for seed in test.seeds:
        reason, used = run_seed(root, test, seed, log_dir, True)
        cpu += used
        if reason is None:
            continue
        if "time-out after" in reason:
            return "TIME-OUT", reason, None, cpu
        return "KILLED", reason, seed, cpu
    return "SURVIVED", "", None, cpu


def baseline(test, seed):
    """Runs one seed of a test on the unmutated design. Returns (None or the reason it failed, CPU
    seconds)."""
    root = WORK / "baseline"
    files = str(test.directory / "files.f")
    if not build_check(root, files, root / "log" / f"build_{test.name}_{seed}.log"):
        return "does not build", 0.0
    return run_seed(root, test, seed, root / "log", True)


def main():
    global WORK
    parser = argparse.ArgumentParser(description="Run the mutants of the ready units.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--work", type=Path, default=WORK, help="work folder")
    parser.add_argument("ids", nargs="*", help="mutants to run (default: all of the ready units)")
    options = parser.parse_args()
    WORK = options.work
    prove.WORK = WORK / "equivalence"
    if "SIM_BUILD" not in os.environ or "SIM_RUN" not in os.environ:
        sys.exit("SIM_RUN and SIM_BUILD are not set; run the mutants through make")

    start = time.monotonic()
    rows = read_table()
    ready = {words[0] for words in read_words(READY)}
    waivers = {words[0]: " ".join(words[1:]) for words in read_words(WAIVERS)}
    tests = run_tests.read_tests(TESTS)
    if options.ids:
        selected = [row for row in rows if row["id"] in options.ids]
    else:
        selected = [row for row in rows if row["unit"] in ready]
    print(f"{len(selected)} of {len(rows)} mutants selected", flush=True)

    results = {}
    for row in selected:
        test = tests.get(row["test"])
        if test is None:
            results[row["id"]] = ("ERROR", f"test {row['test']} is not registered")
        elif test.problem or test.kind == "script":
            results[row["id"]] = ("ERROR", f"test {row['test']} cannot run a mutant")
    WORK.mkdir(parents=True, exist_ok=True)
    copy_tree(WORK / "baseline")
    (WORK / "baseline" / "log").mkdir()

    # A mutant with a proof job and no waiver goes to the prover first, because its test is known
    # not to kill it, and it runs its test only when the proof fails. Every other mutant runs its
    # test. A seed that killed one runs again on the unmutated design, in the same pool.
    pending = [row for row in selected if row["id"] not in results]
    first_proofs = [
        row for row in pending if row["id"] not in waivers and prove.proof_job(row)
    ]
    first_runs = [row for row in pending if row not in first_proofs]
    # Top-level tests take longest, so their mutants start first.
    first_runs.sort(key=lambda row: tests[row["test"]].kind != "model")
    killers = {}
    checks = {}
    proofs = {}
    spent = {"proofs": 0.0, "mutant runs": 0.0, "unmutated runs": 0.0}
    with concurrent.futures.ThreadPoolExecutor(
        max_workers=options.jobs, initializer=run_tests.pin_worker
    ) as pool:
        proved = {
            pool.submit(prove.prove, row, prove.TIMEOUT, 1): row for row in first_proofs
        }
        runs = {pool.submit(run_mutant, row, tests[row["test"]]): row for row in first_runs}
        for future in concurrent.futures.as_completed(proved):
            row = proved[future]
            proof, note, cpu = future.result()
            spent["proofs"] += cpu
            if proof == "PASS":
                results[row["id"]] = ("EQUIVALENT", f"proof passed, {note}")
                print(f"EQUIVALENT {row['id']} {note} ({cpu:.0f} s CPU)", flush=True)
            else:
                proofs[row["id"]] = note
                runs[pool.submit(run_mutant, row, tests[row["test"]])] = row
        for future in concurrent.futures.as_completed(runs):
            row = runs[future]
            status, reason, seed, cpu = future.result()
            spent["mutant runs"] += cpu
            if status == "SURVIVED" and row["id"] in proofs:
                reason = f"proof failed: {proofs[row['id']]}"
            results[row["id"]] = (status, reason)
            line = f"{status} {row['id']} {row['test']} ({cpu:.0f} s CPU) {reason}"
            print(line.rstrip(), flush=True)
            if status == "KILLED":
                key = (row["test"], seed)
                if key not in killers:
                    checks[key] = pool.submit(baseline, tests[row["test"]], seed)
                killers.setdefault(key, []).append(row["id"])

        for (name, seed), future in checks.items():
            reason, cpu = future.result()
            spent["unmutated runs"] += cpu
            print(
                f"{'FAIL' if reason else 'PASS'} unmutated {name} seed {seed} ({cpu:.0f} s CPU)",
                flush=True,
            )
            if reason:
                for row_id in killers[(name, seed)]:
                    results[row_id] = ("ERROR", f"{name} fails unmutated: {reason}")

    counts = {}
    passed = 0
    failed = 0
    with open(WORK / "results.tsv", "w") as table:
        for row in selected:
            status, reason = results[row["id"]]
            if status == "SURVIVED" and row["id"] in waivers:
                status, reason = "WAIVED", waivers[row["id"]]
            counts[status] = counts.get(status, 0) + 1
            if status in ("KILLED", "EQUIVALENT", "WAIVED"):
                passed += 1
            else:
                failed += 1
            where = f"{row['unit']} {row['file']}:{row['line']} {row['kind']}"
            note = f": {reason}" if reason else ""
            print(f"{status} {row['id']} ({where}){note}")
            table.write("\t".join([row["id"], status, reason]) + "\n")

    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers in {WAIVERS}, at most {MAX_WAIVERS} are allowed")
        failed += 1
    print(", ".join(f"{counts[status]} {status.lower()}" for status in sorted(counts)) or "none run")
    print("CPU seconds: " + ", ".join(f"{name} {cpu:.0f}" for name, cpu in spent.items()))
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(
        f"{(usage.ru_utime + usage.ru_stime) / 60:.1f} CPU minutes in "
        f"{(time.monotonic() - start) / 60:.1f} minutes on {options.jobs} jobs"
    )
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
