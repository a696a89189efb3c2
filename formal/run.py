#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

JOBS = ["rob", "dispatch"]
TASKS = {"prove": "PASS", "cover": "PASS"}

# Planted faults, each applied to a copy of the RTL, that must make the proof fail
MUTANTS = [
    ("rob", "rtl/hsd_rob.sv",
     "&& !(llr_rob_valid && (write_bank == read_bank));",
     "&& !(llr_rob_valid && (write_bank != read_bank));"),
    ("rob", "rtl/hsd_rob.sv",
     "end else if (egress_rob_free && (egress_rob_free_slot == SLOT_W'(slot))) begin",
     "end else if (egress_rob_free) begin"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "borrowed = (POOL_W'(s1_excess_q) < free_after_credit) ? POOL_W'(s1_excess_q)",
     "borrowed = (POOL_W'(s1_excess_q) < pool_free_q) ? POOL_W'(s1_excess_q)"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "pool_lent_q <= lent_after_credit + borrowed;",
     "pool_lent_q <= lent_after_credit;"),
]


def run_sby(sby_file, workdir, task):
    shutil.rmtree(workdir, ignore_errors=True)
    log = workdir.with_suffix(".log")
    with open(log, "w") as out:
        subprocess.run(["sby", "-f", "-d", str(workdir), str(sby_file), task],
                       stdout=out, stderr=subprocess.STDOUT, check=False)
    status = workdir / "status"
    if not status.exists():
        return "ERROR"
    words = status.read_text().split()
    return words[0] if words else "ERROR"


def make_mutant(build, label, job, rtl, old, new):
    folder = build / f"mutant_{label}"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    text = Path(rtl).read_text()
    if text.count(old) != 1:
        return None
    mutant = folder / Path(rtl).name
    mutant.write_text(text.replace(old, new))
    sby = Path(f"formal/{job}.sby").read_text()
    if sby.count(f"\n{rtl}\n") != 1:
        return None
    sby = sby.replace(f"\n{rtl}\n", f"\n{mutant.resolve()}\n")
    sby_file = folder / f"{job}.sby"
    sby_file.write_text(sby)
    return sby_file


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    args = parser.parse_args()
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    results = []
    for job in JOBS:
        for task, want in TASKS.items():
            workdir = build / f"{job}_{task}"
            got = run_sby(Path(f"formal/{job}.sby"), workdir, task)
            results.append((f"{job} {task}", want, got))

    for number, (job, rtl, old, new) in enumerate(MUTANTS, 1):
        sby_file = make_mutant(build, f"{job}_{number}", job, rtl, old, new)
        name = f"{job} mutant {number}"
        if sby_file is None:
            results.append((name, "FAIL", "NOT APPLIED"))
            continue
        results.append((name, "FAIL", run_sby(sby_file, sby_file.parent / "prove", "prove")))

    failed = 0
    lines = []
    for name, want, got in results:
        ok = got == want
        failed += not ok
        lines.append(f"{name:20s} expected {want:5s} got {got:12s} {'ok' if ok else 'WRONG'}")
    summary = "\n".join(lines) + "\n"
    (build / "summary.txt").write_text(summary)
    sys.stdout.write(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
