#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "mutants"))
import run as mutants  # noqa: E402

TABLE = Path("formal/planted.tsv")
TESTS = Path("dv/tests.list")
COLUMNS = ["id", "property", "file", "old", "new", "proof", "test"]
PROOF_CPU_LIMIT = 1800
PROOF_TIMEOUT = 3600


def read_table():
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


def assertion(row):
    """The assertion named in parentheses at the end of the property column."""
    match = re.search(r"\((\w+)\)\s*$", row["property"])
    if not match:
        sys.exit(f"{TABLE}: row {row['id']} names no assertion in parentheses")
    return re.compile(r"\b" + match.group(1) + r"\b")


def plant(row, root):
    """Returns a problem, or None once the old text is replaced. It must occur exactly once."""
    path = root / row["file"]
    if not path.exists():
        return f"{row['file']} is missing"
    text = path.read_text()
    found = text.count(row["old"])
    if found != 1:
        return f"old text found {found} times in {row['file']}"
    path.write_text(text.replace(row["old"], row["new"]))
    return None


def prove(row, root):
    """Runs the named proof task on the copy. Returns (failed for the property, note)."""
    job, task = row["proof"].split()
    logs = (root / "formal_logs").resolve()
    logs.mkdir(exist_ok=True)
    command = ["bash", "formal/run_task.sh", str(logs), str(PROOF_CPU_LIMIT), str(PROOF_TIMEOUT)]
    command += [f"formal/{job}/{job}.sby", task]
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    output = result.stdout + result.stderr
    (root / "proof.log").write_text(output)
    lines = output.splitlines()
    summary = lines[0] if lines else "no output"
    if result.returncode == 0:
        return False, f"proof passed: {summary}"
    # A failure counts only when the prover reports FAIL with a counterexample to the planted
    # property, not for an error, a time-out or an induction step that does not close.
    if "(FAIL;" not in summary:
        return False, f"proof failed otherwise: {summary}"
    pattern = assertion(row)
    markers = ("counterexample", "failed assertion", "Assert failed")
    named = [line.strip() for line in lines if any(marker in line for marker in markers)]
    hits = [line for line in named if pattern.search(line)]
    if hits:
        return True, hits[0]
    return False, f"proof failed otherwise: {summary} {' '.join(named)[:200]}"


def simulate(row, root, test):
    """Runs the named test's seeds on the copy. Returns (failed for the property, note)."""
    if not mutants.build_check(root, str(test.directory / "files.f"), root / "build.log"):
        return False, f"does not build, see {root / 'build.log'}"
    log_dir = root / "log"
    log_dir.mkdir(exist_ok=True)
    pattern = assertion(row)
    for seed in test.seeds:
        # The seed runs to its end, because another checker may stop first on the same bug. The
        # simulator names a failed assertion's scope on the line after its error.
        reason = mutants.run_seed(root, test, seed, log_dir, False)
        if reason is None:
            continue
        if "time-out after" in reason:
            return False, f"timed out: {reason}"
        lines = (log_dir / f"{test.name}_{seed}.log").read_text(errors="replace").splitlines()
        for index, line in enumerate(lines):
            if not mutants.FAILING_LINE.search(line):
                continue
            scope = lines[index + 1].strip() if index + 1 < len(lines) else ""
            if pattern.search(line) or (scope.startswith("Time:") and pattern.search(scope)):
                return True, f"seed {seed}: {line.strip()} {scope}"[:300]
        return False, f"failed otherwise: {reason}"
    return False, "test passed"


def run_row(row, tests, work):
    root = work / row["id"]
    mutants.copy_tree(root)
    problem = plant(row, root)
    if problem:
        return "ERROR", problem
    test = tests.get(row["test"])
    if test is None or test.problem or test.kind == "script":
        return "ERROR", f"test {row['test']} cannot run a planted bug"
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        proof = pool.submit(prove, row, root)
        simulation = pool.submit(simulate, row, root, test)
        proof_failed, proof_note = proof.result()
        test_failed, test_note = simulation.result()
    status = "PASS" if proof_failed and test_failed else "FAIL"
    return status, f"proof {row['proof']}: {proof_note}; test {row['test']}: {test_note}"


def main():
    parser = argparse.ArgumentParser(description="Run the deliberate test bugs of the table.")
    parser.add_argument("--work", type=Path, default=Path("build/planted"), help="work folder")
    parser.add_argument("--jobs", type=int, default=1, help="rows at once, two processes each")
    parser.add_argument("ids", nargs="*", help="rows to run (default: all)")
    options = parser.parse_args()
    if "SIM_BUILD" not in os.environ or "SIM_RUN" not in os.environ:
        sys.exit("SIM_RUN and SIM_BUILD are not set; run the planted bugs through make")

    start = time.monotonic()
    rows = read_table()
    for row in rows:
        assertion(row)
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    tests = mutants.run_tests.read_tests(TESTS)
    options.work.mkdir(parents=True, exist_ok=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        runs = {pool.submit(run_row, row, tests, options.work): row for row in rows}
        for future in concurrent.futures.as_completed(runs):
            row = runs[future]
            status, note = future.result()
            failed += status != "PASS"
            print(f"{status} planted {row['id']} ({row['property']}): {note}", flush=True)
    minutes = (time.monotonic() - start) / 60
    print(f"{len(rows) - failed} passed, {failed} failed, {minutes:.1f} minutes")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
