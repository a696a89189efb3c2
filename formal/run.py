#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

# Tasks of each job, all expected to pass. The pool's total is proved in a
# run of its own, which assumes what the dispatcher's proof has proved.
JOBS = {
    "rob": ["prove", "cover"],
    "dispatch": ["prove", "total", "cover"],
    "bound": ["prove", "soft", "cover"],
    "arb": ["prove", "cover"],
    "apr": ["prove", "cover"],
    "lookahead": ["prove", "cover"],
}
MUTANT_TASK = "catch"

# Start order of the tasks. The pool's total takes about half of all the
# solver time, so it starts first.
TASK_ORDER = {"total": 0, "soft": 0, "prove": 1, "catch_empty": 2}

# Planted faults, each applied to a copy of the RTL, that must make the proof
# fail, with the bounded task that shows it when that is not catch. A fault
# seen only near an empty pool needs more than 20 steps from reset at a
# ceiling of 512, so catch_empty checks the last step alone. A fault of the
# look-ahead's path FIFO shows only once paths leave the chain, so
# catch_fifo checks it with a shorter stand-in chain.
MUTANTS = [
    ("rob", "rtl/hsd_rob.sv",
     "&& !(llr_rob_valid && (write_bank == read_bank));",
     "&& !(llr_rob_valid && (write_bank != read_bank));"),
    ("rob", "rtl/hsd_rob.sv",
     "end else if (egress_rob_free && (egress_rob_free_slot == SLOT_W'(slot))) begin",
     "end else if (egress_rob_free) begin"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "pool_free_q <= free_after_dispatch - POOL_W'(topup_nodes);",
     "pool_free_q <= free_after_dispatch;"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "assign topup_nodes = (POOL_W'(topup_need) < free_after_dispatch)",
     "assign topup_nodes = (POOL_W'(topup_need) < pool_free_q)",
     "catch_empty"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "&& !pool_reload && free_after_dispatch != '0;",
     "&& !pool_reload;",
     "catch_empty"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     ": (engine_dispatch_topup_req & (~engine_dispatch_topup_req + NUM_ENGINES'(1)));",
     ": engine_dispatch_topup_req;"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "dispatch_engine_load.grant = nodes_t'(s2_re_q.tag.cfg.avg);",
     "dispatch_engine_load.grant = nodes_t'(s2_re_q.tag.cfg.cap);"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "lent_after_credit = (pool_lent_q > credit_borrowed_q) ? pool_lent_q - credit_borrowed_q : '0;",
     "lent_after_credit = pool_lent_q;"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "free_room = ctrl_dispatch_pool_max - lent_after_credit;",
     "free_room = ctrl_dispatch_pool_max;"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "assign rest_nodes = dispatch_trimmed ? POOL_W'(s2_rest_q) : '0;",
     "assign rest_nodes = '0;"),
    ("dispatch", "rtl/hsd_dispatch.sv",
     "< free_after_dispatch) ? topup_need",
     "< free_after_dispatch) ? topup_t'(TOPUP_MAX)"),
    ("bound", "rtl/hsd_engine_bound.sv",
     "assign base_tail_s2 = tail_s2 ? ml_dist_s2 : base_s2;",
     "assign base_tail_s2 = base_s2;"),
    ("bound", "rtl/hsd_engine_bound.sv",
     "clip_s1[dim] = leaf_bound_ml_dist_s1;",
     "clip_s1[dim] = leaf_bound_clip_s1;"),
    ("bound", "rtl/hsd_engine_bound.sv",
     "&& engine_bound_nodes_s1 >= nodes_t'(engine_bound_avg_s1);",
     "&& engine_bound_nodes_s1 > nodes_t'(engine_bound_avg_s1);"),
    ("bound", "rtl/hsd_engine_bound.sv",
     "&& engine_bound_ped_s2 < clip_s2[q%2]) begin",
     ") begin"),
    ("bound", "rtl/hsd_engine_bound.sv",
     "assign tail_s1 = !engine_bound_unlimited_s1 && !at_level_s1[0]",
     "assign tail_s1 = !engine_bound_unlimited_s1"),
    ("bound", "rtl/hsd_engine_bound.sv",
     "      if (tail_s1) begin\n        clip_s1[dim] = leaf_bound_ml_dist_s1;",
     "      if (tail_s1 && !engine_bound_soft_s1) begin\n        clip_s1[dim] = leaf_bound_ml_dist_s1;",
     "soft_catch"),
    ("arb", "rtl/hsd_llr_arb.sv",
     "assign arb_req_grant = win_q & {NUM_REQ{!grant_q}};",
     "assign arb_req_grant = win_q;"),
    ("arb", "rtl/hsd_llr_arb.sv",
     "beats[i][j] = ahead[AGE_W-1] || !behind[AGE_W-1];",
     "beats[i][j] = behind[AGE_W-1] || !ahead[AGE_W-1];"),
    ("arb", "rtl/hsd_llr_arb.sv",
     "beats[i][j] = ahead[AGE_W-1] || !behind[AGE_W-1];",
     "beats[i][j] = ahead[AGE_W-1];"),
    ("arb", "rtl/hsd_llr_arb.sv",
     "beats[i][j] = ahead[AGE_W-1] || !behind[AGE_W-1];",
     "beats[i][j] = req_arb_age[i] <= req_arb_age[j];"),
    ("arb", "rtl/hsd_llr_arb.sv",
     "grant_q <= win_valid_q && !grant_q;",
     "grant_q <= win_valid_q;"),
    ("apr", "rtl/hsd_rob_apr.sv",
     "assign read_go    = llr_apr_rd_en && !(dispatch_apr_wr_en && (write_bank == read_bank));",
     "assign read_go    = llr_apr_rd_en;"),
    ("apr", "rtl/hsd_rob_apr.sv",
     "apr_llr_rd_retry <= llr_apr_rd_en && !read_go;",
     "apr_llr_rd_retry <= 1'b0;"),
    ("apr", "rtl/hsd_rob_apr.sv",
     "assign apr_llr_rd_bytes = bank_bytes[read_bank_q];",
     "assign apr_llr_rd_bytes = bank_bytes[~read_bank_q];"),
    ("apr", "rtl/hsd_rob_apr.sv",
     "assign bank_addr  = bank_write ? write_addr : read_addr;",
     "assign bank_addr  = read_addr;"),
    ("apr", "rtl/hsd_rob_apr.sv",
     "apr_llr_rd_valid <= read_go;",
     "apr_llr_rd_valid <= llr_apr_rd_en;"),
    ("lookahead", "rtl/hsd_lookahead.sv",
     "free_q <= held_next < HELD_W'(RECORDS);",
     "free_q <= held_next <= HELD_W'(RECORDS);"),
    ("lookahead", "rtl/hsd_lookahead.sv",
     "assign rec_close = in_take && ingest_la_re.tag.last_in_group;",
     "assign rec_close = in_take && (ingest_la_re.tag.last_in_group || ingest_la_re.tag.erased);"),
    ("lookahead", "rtl/hsd_lookahead.sv",
     "if (rec_close && intake_rec_q == LA_REC_W'(r)) begin",
     "if (1'b0) begin"),
    ("lookahead", "rtl/hsd_lookahead.sv",
     "assign head_needs_ord = !head.token || head.last;",
     "assign head_needs_ord = !head.token;"),
    ("lookahead", "rtl/hsd_lookahead.sv",
     "assign head_order = ord_ok_q[head.rec] ? ord_q[head.rec] : qr_la_ord.order;",
     "assign head_order = ord_q[head.rec];"),
    ("lookahead", "rtl/hsd_lookahead.sv",
     "unit_count_q < (ENTRY_W + 1)'(ENTRIES)",
     "unit_count_q <= (ENTRY_W + 1)'(ENTRIES)"),
    ("lookahead", "rtl/hsd_lookahead.sv",
     "chain_valid && path_count_q == '0 && !read_pend_q && !out_valid_q;",
     "chain_valid && path_count_q == '0 && !read_pend_q;",
     "catch_fifo"),
]


def run_sby(sby_file, workdir, task):
    shutil.rmtree(workdir, ignore_errors=True)
    log = workdir.with_suffix(".log")
    # One solver per task: the base case and the induction step take turns
    with open(log, "w") as out:
        subprocess.run(["sby", "-j", "1", "-f", "-d", str(workdir), str(sby_file), task],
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
    parser.add_argument("--solvers", type=int, default=len(os.sched_getaffinity(0)),
                        help="solver processes at once, by default one per core this process may use")
    args = parser.parse_args()
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    runs = []
    for job, tasks in JOBS.items():
        for task in tasks:
            runs.append((f"{job} {task}", "PASS", (Path(f"formal/{job}.sby"), build / f"{job}_{task}", task)))
    for number, (job, rtl, old, new, *task) in enumerate(MUTANTS, 1):
        task = task[0] if task else MUTANT_TASK
        sby_file = make_mutant(build, f"{job}_{number}", job, rtl, old, new)
        run = None if sby_file is None else (sby_file, sby_file.parent / task, task)
        runs.append((f"{job} mutant {number}", "FAIL", run))

    # Mutants that no longer match the RTL text count as failures of the flow.
    # A mutant is caught only by a trace from reset, which the bounded check
    # gives, because a failed induction step alone may start from a state that
    # reset never reaches.
    def status(run):
        if run is None:
            return "NOT APPLIED"
        got = run_sby(*run)
        if got == "FAIL" and not (run[1] / "engine_0" / "trace.vcd").exists():
            return "NO TRACE"
        return got

    order = sorted(range(len(runs)),
                   key=lambda index: TASK_ORDER.get(runs[index][2][2], 3) if runs[index][2] else 3)
    with ThreadPoolExecutor(max_workers=max(1, args.solvers)) as pool:
        started = dict(zip(order, pool.map(status, [runs[index][2] for index in order])))
    results = [(name, want, started[index]) for index, (name, want, _) in enumerate(runs)]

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
