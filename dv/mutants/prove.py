#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from pathlib import Path

import run

PROOFS = Path("dv/mutants/equivalence")
WORK = Path("build/mutants/equivalence")
TIMEOUT = 1800
EQY_JOBS = 4
# The proof jobs read the design and their harnesses from these folders of both copies.
COPIED = ("rtl", "dv/mutants/equivalence")


def proof_job(row):
    job = PROOFS / f"{row['id']}.eqy"
    return job if job.exists() else None


def longest_timeout(row):
    """The longest strategy time-out of a mutant's proof job, in seconds."""
    job = proof_job(row)
    text = job.read_text() if job else ""
    timeouts = re.findall(r"^timeout\s+(\d+)", text, re.MULTILINE)
    return max((int(value) for value in timeouts), default=0)


def prepare(root, row):
    """Lays out gold/ and gate/ under root and mutates gate/. Returns a problem or None."""
    if root.exists():
        shutil.rmtree(root)
    for side in ("gold", "gate"):
        for folder in COPIED:
            shutil.copytree(folder, root / side / folder, ignore=run.COPIED_IGNORE)
    return run.apply_mutant(row, root / "gate")


def descendants(pid):
    children = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            parent = int((entry / "stat").read_text().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry.name))
    found = []
    waiting = [pid]
    while waiting:
        for child in children.get(waiting.pop(), []):
            found.append(child)
            waiting.append(child)
    return found


def stop_tree(pid):
    for member in [pid] + descendants(pid):
        try:
            os.killpg(os.getpgid(member), signal.SIGKILL)
        except ProcessLookupError:
            pass


def prove(row, timeout=TIMEOUT, jobs=EQY_JOBS):
    """Returns ("PASS", note, CPU seconds) when eqy proves the mutant equivalent, else ("FAIL",
    reason, CPU seconds)."""
    job = proof_job(row)
    if job is None:
        return "FAIL", "no proof job", 0.0
    root = WORK / row["id"]
    problem = prepare(root, row)
    if problem:
        return "FAIL", problem, 0.0
    log = root / "eqy.log"
    command = ["eqy", "-f", "-j", str(jobs), "-d", "work", str(job.resolve())]
    with open(log, "w") as output:
        try:
            process = subprocess.Popen(
                command, cwd=root, stdout=output, stderr=subprocess.STDOUT, start_new_session=True
            )
        except OSError as error:
            return "FAIL", f"eqy did not start: {error}", 0.0
        # eqy starts its provers in process groups of their own, so every descendant is found
        # before eqy goes.
        expired = threading.Event()

        def kill():
            expired.set()
            stop_tree(process.pid)

        timer = threading.Timer(timeout, kill)
        timer.start()
        # wait4 gives the CPU time of eqy and every prover it waited for.
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        returncode = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        if expired.is_set():
            return "FAIL", f"time-out after {timeout} s, see {log}", cpu
    text = log.read_text(errors="replace")
    partitions = re.findall(r"Successfully proved equivalence of partition (\S+)", text)
    if returncode == 0 and (root / "work" / "PASS").exists() and partitions:
        return "PASS", f"{len(partitions)} partitions proved", cpu
    unproved = re.findall(r"Failed to prove equivalence of partition (\S+)", text)
    if unproved:
        return "FAIL", f"not proved: {' '.join(unproved[:4])}, see {log}", cpu
    return "FAIL", f"eqy exit {returncode}, see {log}", cpu


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent with eqy.")
    parser.add_argument("ids", nargs="*", help="mutants to prove (default: all with a job)")
    parser.add_argument(
        "--jobs", type=int, default=os.cpu_count() or 1, help="processes to use in all"
    )
    parser.add_argument("--timeout", type=int, default=TIMEOUT)
    options = parser.parse_args()

    rows = {row["id"]: row for row in run.read_table()}
    job_ids = sorted(path.stem for path in PROOFS.glob("*.eqy"))
    for name in job_ids:
        if name not in rows:
            sys.exit(f"{PROOFS / name}.eqy names no row of {run.TABLE}")
    for name in options.ids:
        if name not in rows:
            sys.exit(f"{name} is not a row of {run.TABLE}")
    selected = [rows[name] for name in (options.ids or job_ids)]
    if not selected:
        print("no proof jobs")
        print("0 passed, 1 failed")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    workers = max(1, options.jobs // EQY_JOBS)
    # Jobs with the longest strategy time-out start first, so that a long proof does not start last.
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {
            row["id"]: pool.submit(prove, row, options.timeout)
            for row in sorted(selected, key=longest_timeout, reverse=True)
        }
        results = [futures[row["id"]].result() for row in selected]

    passed = 0
    for row, (status, note, cpu) in zip(selected, results):
        passed += status == "PASS"
        where = f"{row['unit']} {row['file']}:{row['line']}"
        print(f"{status} {row['id']} ({where}): {note}, {cpu:.0f} s CPU")
    print(f"{passed} passed, {len(selected) - passed} failed")
    return 0 if passed == len(selected) else 1


if __name__ == "__main__":
    sys.exit(main())
