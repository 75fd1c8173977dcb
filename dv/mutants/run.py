#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import prove

TABLE = Path("dv/mutants/mutants.tsv")
READY = Path("dv/mutants/units_ready.list")
WAIVERS = Path("dv/mutants/waivers.list")
TESTS = Path("dv/tests.list")
WORK = Path("build/mutants")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]
MAX_WAIVERS = 2
PROOF_JOBS = 2
COPIED_IGNORE = shutil.ignore_patterns(".git", "build", "__pycache__", "obj_dir")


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


def run_test(root, test, logs):
    runner = subprocess.run(
        [sys.executable, "dv/run_tests.py", "--jobs", "1", "--logs", str(logs), test],
        cwd=root,
        capture_output=True,
        text=True,
    )
    output = runner.stdout + runner.stderr
    if re.search(rf"^PASS {re.escape(test)}\b", output, re.MULTILINE):
        return "pass", ""
    match = re.search(rf"^FAIL {re.escape(test)} \((.*)\)$", output, re.MULTILINE)
    if match:
        return ("time-out" if "time-out" in match.group(1) else "fail"), match.group(1)
    return "error", output.strip().splitlines()[-1] if output.strip() else "no result"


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


def baseline(test, test_dirs):
    root = WORK / f"baseline_{test}"
    copy_tree(root)
    if not build_check(root, f"{test_dirs[test]}/files.f", root / "build.log"):
        return "does not build"
    result, reason = run_test(root, test, (root / "log").resolve())
    return None if result == "pass" else reason or result


def run_mutant(row, test_dirs):
    root = WORK / row["id"]
    copy_tree(root)
    problem = apply_mutant(row, root)
    if problem:
        return "LINE-GONE", problem
    files = f"{test_dirs[row['test']]}/files.f"
    if not build_check(root, files, root / "build.log"):
        return "BUILD-ERROR", f"see {root / 'build.log'}"
    result, reason = run_test(root, row["test"], (root / "log").resolve())
    if result == "pass":
        return "SURVIVED", ""
    if result == "time-out":
        return "TIME-OUT", reason
    if result == "fail":
        return "KILLED", reason
    return "ERROR", reason


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the ready units.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    options = parser.parse_args()
    if "SIM_BUILD" not in os.environ or "SIM_RUN" not in os.environ:
        sys.exit("SIM_RUN and SIM_BUILD are not set; run the mutants through make")

    rows = read_table()
    ready = {words[0] for words in read_words(READY)}
    waivers = {words[0]: " ".join(words[1:]) for words in read_words(WAIVERS)}
    test_dirs = {words[0]: words[2] for words in read_words(TESTS) if len(words) >= 3}
    selected = [row for row in rows if row["unit"] in ready]
    print(f"{len(selected)} of {len(rows)} mutants belong to ready units")

    results = {}
    for row in selected:
        if row["test"] not in test_dirs:
            results[row["id"]] = ("ERROR", f"test {row['test']} is not registered")
    WORK.mkdir(parents=True, exist_ok=True)
    tests = sorted({row["test"] for row in selected if row["id"] not in results})

    # The equivalence proofs are long, so they start beside the simulations.
    provable = [row for row in selected if prove.proof_job(row)]
    proof_pool = concurrent.futures.ThreadPoolExecutor(max_workers=PROOF_JOBS)
    proofs = {row["id"]: proof_pool.submit(prove.prove, row) for row in provable}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        broken = dict(zip(tests, pool.map(lambda test: baseline(test, test_dirs), tests)))
        for row in selected:
            if row["id"] not in results and broken[row["test"]]:
                reason = f"test {row['test']} fails unmutated: {broken[row['test']]}"
                results[row["id"]] = ("ERROR", reason)
        pending = [row for row in selected if row["id"] not in results]
        for row, result in zip(pending, pool.map(lambda row: run_mutant(row, test_dirs), pending)):
            results[row["id"]] = result

    proof_pool.shutdown(wait=True)
    for row_id, future in proofs.items():
        status, reason = results[row_id]
        proof, note = future.result()
        if status == "SURVIVED" and proof == "PASS":
            results[row_id] = ("EQUIVALENT", f"proof passed, {note}")
        elif status == "SURVIVED":
            results[row_id] = (status, f"proof failed: {note}")
        elif status == "KILLED" and proof == "PASS":
            # Equivalent designs pass the same tests, so either the proof or the test is wrong.
            results[row_id] = ("CONFLICT", f"killed ({reason}) yet proved equivalent")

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
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
