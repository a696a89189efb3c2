#!/usr/bin/env python3
"""Runs each mutant of the table on a copy of the tree against its catching test.

A mutant is killed when its test fails after the design was built, which
includes a failed assertion and the testbench's cycle watchdog. A mutant that
does not build, a wall-clock time-out or a passing test is not a kill.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FAILED_TEST = re.compile(r"cocotb\.regression\s+\S+ failed")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.txt")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")


def read_rows():
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def read_listed(path):
    listed = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    listed.add(line.split()[0])
    return listed


def prove_one(row, work, timeout):
    folder = os.path.join(work, row["id"] + "-equivalence")
    try:
        result = subprocess.run(
            [os.path.join(ROOT, "dv", "mutants", "prove_equivalent.sh"), row["id"], folder],
            capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    return row, "equivalent" if result.returncode == 0 else "not-proved"


def run_one(row, work, python, timeout):
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns(".git", "build", "build-*"))
    status = subprocess.run(
        [python, os.path.join(copy, "dv", "mutants", "mutate.py"), "apply",
         os.path.join(copy, row["file"]), row["line"], row["old"], row["new"]],
        capture_output=True, text=True)
    if status.returncode != 0:
        return row, "line-gone"
    build = os.path.join(copy, "build")
    test_dir = os.path.join(build, row["test"])
    log = os.path.join(test_dir, "sim.log")
    # A test that has failed decides the mutant, so the later tests of the module are not awaited.
    process = subprocess.Popen(
        ["make", "-C", copy, row["test"], f"BUILD={build}", f"PYTHON={python}"],
        stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, start_new_session=True)
    deadline = time.monotonic() + timeout
    failed_early = False
    while process.poll() is None:
        if os.path.exists(log):
            with open(log, errors="replace") as handle:
                if FAILED_TEST.search(handle.read()):
                    failed_early = True
                    break
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return row, "timeout"
        time.sleep(2)
    if failed_early:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
    returncode = process.returncode
    started = os.path.exists(log) and "cocotb.regression" in open(log, errors="replace").read()
    if not started:
        return row, "no-build"
    if failed_early or returncode != 0:
        shutil.rmtree(copy, ignore_errors=True)
        return row, "killed"
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma list of units whose share runs")
    parser.add_argument("--ids", default="", help="comma list of mutant ids")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="mutants at once, by default one per core this process may use")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--python", default=sys.executable)
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)

    # Copies of the tree would hold the work folder itself and nest without end
    inside = os.path.relpath(args.work, ROOT)
    if not inside.startswith(os.pardir) and inside.split(os.sep)[0] not in ("build",) \
            and not inside.split(os.sep)[0].startswith("build-"):
        parser.error(f"--work {args.work} lies in the tree and outside its build folders")

    rows = read_rows()
    units = set(filter(None, args.units.split(",")))
    if units:
        rows = [row for row in rows if row["unit"] in units]
    ids = set(filter(None, args.ids.split(",")))
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if not rows:
        print("no mutant selected")
        return 1
    waived = read_listed(WAIVED)
    equivalent = read_listed(EQUIVALENT)
    os.makedirs(args.work, exist_ok=True)

    # Waived rows run their whole test, so they start first
    rows.sort(key=lambda row: row["id"] not in waived)

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [
            pool.submit(prove_one, row, args.work, args.timeout) if row["id"] in equivalent
            else pool.submit(run_one, row, args.work, args.python, args.timeout)
            for row in rows
        ]
        for future in concurrent.futures.as_completed(futures):
            row, outcome = future.result()
            note = ""
            if outcome not in ("killed", "equivalent"):
                if row["id"] in waived:
                    note = " (waived)"
                else:
                    failures += 1
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}: {outcome}{note}")
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
