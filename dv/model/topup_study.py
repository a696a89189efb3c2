"""Top-up size and ask threshold of the budget pool, compared on seeds other than the measurement's own."""
import argparse
import pickle
import sys
from pathlib import Path
from multiprocessing import Pool as Workers

import numpy as np

from budget_study import AVG, CAP, CLIP, draw, first_pass, hard, replay
from hsd_schedule import Job, schedule

LAYERS = 4
CHOICES = [(32, 8), (16, 8), (8, 4)]  # top-up size, nodes left at which a context asks


def cached(path, compute):
    if path.exists():
        return pickle.loads(path.read_bytes())
    value = compute()
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(pickle.dumps(value))
    return value


def first_passes(workers, res, qm, unlimited):
    jobs = [(H, y, nv, bits, pilot, LAYERS, qm, [0], unlimited) for H, y, nv, bits, pilot in res]
    out = workers.map(first_pass, jobs, chunksize=8)
    return [(f[0][0][0], f[1]) for f in out]


def run(first, size, ask):
    jobs = [Job(LAYERS, AVG, CAP, done_at) for done_at, _ in first]
    return schedule(jobs, topup_max=size, topup_ask=ask)


def accuracy(workers, cache, seed):
    qm = 6
    res = draw(seed, LAYERS, qm, 20, 84)
    first = cached(cache / f"acc{seed}.pkl", lambda: first_passes(workers, res, qm, True))
    unl_llr = [u[1] for _, u in first]
    unl_err = sum(a != b for f, r in zip(unl_llr, res) for a, b in zip(hard(f), r[3]))
    rows = {}
    for size, ask in CHOICES:
        outcomes, _ = run(first, size, ask)
        replays = [(H, y, nv, bits, pilot, LAYERS, qm, 0, out.nodes) for (H, y, nv, bits, pilot), out in zip(res, outcomes)]
        finals = workers.map(replay, replays, chunksize=8)
        err = near = total = 0
        for (llr, _), r, unl in zip(finals, res, unl_llr):
            err += sum(a != b for a, b in zip(hard(llr), r[3]))
            near += sum(abs(a - b) <= 1 for a, b in zip(llr, unl))
            total += len(llr)
        nodes = np.array([o.nodes for o in outcomes])
        requests = np.mean([o.topups for o in outcomes])
        asking = np.mean([o.asking for o in outcomes])
        rows[(size, ask)] = (err / unl_err, nodes.mean(), np.percentile(nodes, 99), near / total, requests)
        print(f"seed {seed} {size}/{ask} BER ratio {err / unl_err:.3f} (errors {err}, unlimited {unl_err})  "
              f"nodes mean {nodes.mean():.1f} p99 {np.percentile(nodes, 99):.0f}  LLR within 1 LSB "
              f"{near / total:.4f}  top-ups per RE {requests:.2f}  cycles asking per RE {asking:.2f}", flush=True)
    return rows


def throughput(workers, cache, seed):
    qm = 8
    rows = {}
    for snr in (10, 20, 30):
        res = draw(seed + snr, LAYERS, qm, snr, 52)
        first = cached(cache / f"thr{seed}_{snr}.pkl", lambda: first_passes(workers, res, qm, False))
        for size, ask in CHOICES:
            outcomes, _ = run(first, size, ask)
            turns = np.mean([o.turns for o in outcomes])
            requests = np.mean([o.topups for o in outcomes])
            rows[(snr, size, ask)] = (turns, requests)
            print(f"seed {seed} 256-QAM {snr} dB {size}/{ask} turns per RE {turns:.1f}  top-ups per RE "
                  f"{requests:.2f}  cuts {sum(o.ending == 'cut' for o in outcomes)}", flush=True)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, nargs="*", default=list(range(2, 10)))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--cache", type=Path, default=Path("build/topup_study"))
    parser.add_argument("--prepare", action="store_true", help="only the searches, which no pool setting changes")
    args = parser.parse_args()
    with Workers(args.jobs) as workers:
        if args.prepare:
            for seed in args.seeds:
                qm = 6
                res = draw(seed, LAYERS, qm, 20, 84)
                cached(args.cache / f"acc{seed}.pkl", lambda: first_passes(workers, res, qm, True))
                for snr in (10, 20, 30):
                    res = draw(seed + snr, LAYERS, 8, snr, 52)
                    cached(args.cache / f"thr{seed}_{snr}.pkl", lambda: first_passes(workers, res, 8, False))
                print(f"seed {seed} searched", flush=True)
            return 0
        acc = {seed: accuracy(workers, args.cache, seed) for seed in args.seeds}
        thr = {seed: throughput(workers, args.cache, seed) for seed in args.seeds}
    for size, ask in CHOICES:
        ratio = np.mean([acc[s][(size, ask)][0] for s in args.seeds])
        mean = np.mean([acc[s][(size, ask)][1] for s in args.seeds])
        p99 = np.mean([acc[s][(size, ask)][2] for s in args.seeds])
        near = np.mean([acc[s][(size, ask)][3] for s in args.seeds])
        requests = np.mean([acc[s][(size, ask)][4] for s in args.seeds])
        worst = {snr: max(thr[s][(snr, size, ask)][0] for s in args.seeds) for snr in (10, 20, 30)}
        print(f"mean over seeds {size}/{ask}: BER ratio {ratio:.3f}  nodes mean {mean:.1f} p99 {p99:.0f}  "
              f"LLR within 1 LSB {near:.4f}  top-ups per RE {requests:.2f}  most turns per RE "
              + "  ".join(f"{snr} dB {value:.1f}" for snr, value in worst.items()), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
