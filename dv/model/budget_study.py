"""Budgeted accuracy and engine turns of the budget rules, from the model and the approximate schedule."""
import argparse
import sys
from pathlib import Path
from multiprocessing import Pool as Workers

import numpy as np

from hsd_model import ORDER_MIN_RESIDUAL, llrs, qr_group, rotate, search
from hsd_schedule import Job, schedule

sys.path.append(str(Path(__file__).resolve().parent.parent / "top"))
from hsd_env import RECOMMENDED, Desc, Source  # noqa: E402

RADIUS = RECOMMENDED["radius"]
FRAC = RECOMMENDED["frac"]
CLIP = RECOMMENDED["clip"]
AVG = RECOMMENDED["avg"]
CAP = RECOMMENDED["cap"]
POOL_MAX = 1024
GROUP = 4

# Designs: switch point of the tail relative to AVG, and whether top-ups need a pending node below D
DESIGNS = {
    "current": dict(tail=None, gate=False),
    "A": dict(tail=0, gate=False),
    "B": dict(tail=None, gate=True),
    "C-32": dict(tail=-32, gate=False),
    "C-16": dict(tail=-16, gate=False),
    "C+32": dict(tail=32, gate=False),
}


def draw(seed, layers, qm, snr_db, nprb, nsym=2):
    # The allocation of the top-level measurement, from its own source model and seed
    source = Source(seed + 2)
    desc = Desc(nprb=nprb, nsym=nsym, layers=layers, qm=qm, group=GROUP, alloc_num=1, **RECOMMENDED)
    alloc = source.make(desc, snr_db=snr_db)
    return [(r.H, r.y, r.nv, r.bits, alloc.pilot(index)) for index, r in enumerate(alloc.res)]


_cache = {}


def prepare(args):
    H, y, nv, _, pilot, layers, qm = args
    key = (tuple(map(tuple, H)), tuple(pilot))
    if key not in _cache:
        _cache.clear()
        _cache[key] = qr_group(H, layers, ORDER_MIN_RESIDUAL, qm=qm, pilot=pilot)
    qr = _cache[key]
    return qr, rotate(qr, y, nv, qm, FRAC, CLIP)


def switch(tail):
    # Average budget that puts a design's switch point at AVG + tail
    return None if tail is None else AVG + tail


def pass_gate(res, layers):
    # Per node count n: whether the pending node of turn n + 1 lies below D
    gate = {}
    d_ml = None
    for i, turn in enumerate(res.trace):
        n = layers - 1 + i
        gate[n] = turn.sym is not None and (d_ml is None or turn.ped < d_ml)
        if turn.rule == "leaf":
            d_ml = turn.ped if d_ml is None else min(d_ml, turn.ped)
    return gate


def first_pass(args):
    # Search of one RE to the cap under every switch point, and without a limit
    H, y, nv, bits, pilot, layers, qm, tails, want_unlimited = args
    qr, rot = prepare((H, y, nv, bits, pilot, layers, qm))
    out = {}
    for tail in tails:
        res = search(qr, rot, qm, RADIUS, CAP, switch(tail))
        gate = pass_gate(res, layers) if tail is None else None
        out[tail] = (res.nodes if res.ending == "done" else None, gate)
    unlimited = None
    if want_unlimited:
        res = search(qr, rot, qm, RADIUS, None)
        unlimited = (res.nodes, llrs(qr, rot, res, qm, CLIP, RADIUS))
    return out, unlimited


def replay(args):
    H, y, nv, bits, pilot, layers, qm, tail, nodes = args
    qr, rot = prepare((H, y, nv, bits, pilot, layers, qm))
    res = search(qr, rot, qm, RADIUS, nodes, switch(tail))
    return llrs(qr, rot, res, qm, CLIP, RADIUS), res.tail


def hard(llr):
    return [int(v < 0) for v in llr]


def run_schedule(first, layers, gate, pool_max=None):
    jobs = []
    for done_at, gates in first:
        job = Job(layers, AVG, CAP, done_at)
        if gate:
            job.gate = (lambda g: lambda n: g.get(n, False))(gates)
        jobs.append(job)
    outcomes, cycles = schedule(jobs, pool_max or POOL_MAX)
    return outcomes, cycles


def accuracy(workers, designs, seed, nprb=84, pool_max=None):
    layers, qm = 4, 6
    res = draw(seed, layers, qm, 20, nprb)
    tails = list(dict.fromkeys(d["tail"] for d in designs.values()))
    jobs = [(H, y, nv, bits, pilot, layers, qm, tails, True) for H, y, nv, bits, pilot in res]
    first = workers.map(first_pass, jobs, chunksize=8)
    unl_llr = [f[1][1] for f in first]
    unl_nodes = np.array([f[1][0] for f in first])
    unl_err = sum(a != b for f, r in zip(unl_llr, res) for a, b in zip(hard(f), r[3]))
    print(f"{len(res)} REs, unlimited: mean {unl_nodes.mean():.1f} nodes, median {np.median(unl_nodes):.0f}, "
          f"p90 {np.percentile(unl_nodes, 90):.0f}, bit errors {unl_err}, BER {unl_err / (len(res) * 24):.3e}")
    for name, design in designs.items():
        tail = design["tail"]
        per_re = [(f[0][tail][0], f[0][tail][1]) for f in first]
        outcomes, cycles = run_schedule(per_re, layers, design["gate"], pool_max)
        replays = []
        for (H, y, nv, bits, pilot), out, f in zip(res, outcomes, first):
            replays.append((H, y, nv, bits, pilot, layers, qm, tail, out.nodes))
        finals = workers.map(replay, replays, chunksize=8)
        err = near = total = differ = tails_set = 0
        for (llr, tail_flag), r, unl in zip(finals, res, unl_llr):
            err += sum(a != b for a, b in zip(hard(llr), r[3]))
            differ += hard(llr) != hard(unl)
            near += sum(abs(a - b) <= 1 for a, b in zip(llr, unl))
            total += len(llr)
            tails_set += tail_flag
        nodes = np.array([o.nodes for o in outcomes])
        endings = {e: sum(o.ending == e for o in outcomes) for e in ("done", "grant", "cut")}
        print(f"{name:8s} BER {err / total:.3e} ({err / unl_err:.3f} x)  nodes mean {nodes.mean():.1f} "
              f"p99 {np.percentile(nodes, 99):.0f}  LLR within 1 LSB {near / total:.4f}  differ {differ}  "
              f"TAIL {tails_set}  {endings}  span {cycles / len(res):.3f} cycles per RE", flush=True)


def throughput(workers, designs, seed):
    layers, qm = 4, 8
    tails = list(dict.fromkeys(d["tail"] for d in designs.values()))
    for snr in (10, 20, 30):
        res = draw(seed + snr, layers, qm, snr, 52)
        jobs = [(H, y, nv, bits, pilot, layers, qm, tails, False) for H, y, nv, bits, pilot in res]
        first = workers.map(first_pass, jobs, chunksize=8)
        for name, design in designs.items():
            per_re = [(f[0][design["tail"]][0], f[0][design["tail"]][1]) for f in first]
            outcomes, cycles = run_schedule(per_re, layers, design["gate"])
            turns = np.mean([o.turns for o in outcomes])
            print(f"256-QAM {snr} dB {name:8s} turns per RE {turns:.1f}  nodes p99 "
                  f"{np.percentile([o.nodes for o in outcomes], 99):.0f}  cuts "
                  f"{sum(o.ending == 'cut' for o in outcomes)}  span {cycles / len(res):.3f} cycles per RE", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--designs", nargs="*", default=list(DESIGNS))
    parser.add_argument("--skip-throughput", action="store_true")
    parser.add_argument("--nprb", type=int, default=84)
    parser.add_argument("--pool-max", type=int, default=POOL_MAX)
    args = parser.parse_args()
    designs = {name: DESIGNS[name] for name in args.designs}
    with Workers(args.jobs) as workers:
        accuracy(workers, designs, args.seed, args.nprb, args.pool_max)
        if not args.skip_throughput:
            throughput(workers, designs, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
