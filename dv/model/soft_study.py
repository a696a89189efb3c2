import argparse
import sys
import time
from multiprocessing import Pool as Workers

import numpy as np

import hsd_lookahead
import soft_model as s
from hsd_model import search
from budget_study import AVG, CAP, CLIP, FRAC, RADIUS, draw, prepare, run_schedule

MI_A = 0.5
FRAC_A = FRAC
LAYERS = 4
AGREEMENT = "integer equals floating point"

# Look-ahead use: estimator variances (None without an estimator), seed or first descent, and the bound that
# clears columns and rows. "descent" is the withdrawn first descent on the full metric, "none" slices the levels
# above the leaf inside the search, and "lookahead" is the look-ahead unit's integer path with rotation's soft leaf.
VARIANTS = {
    "seed-var": dict(estimator="variance", use="seed", tight=True),
    "seed-mean": dict(estimator="mean", use="seed", tight=True),
    "none": dict(estimator=None, use=None, tight=True),
    "descent": dict(estimator=None, use="descent", tight=True),
    "path": dict(estimator="variance", use="path", tight=True),
    "lookahead": dict(estimator="integer", use="path", tight=True),
    "path-mean": dict(estimator="mean", use="path", tight=True),
    "path-greedy": dict(estimator="greedy", use="path", tight=True),
    "seed-greedy": dict(estimator="greedy", use="seed", tight=True),
    "none-euclid": dict(estimator=None, use=None, tight=False),
    "path-mean-euclid": dict(estimator="mean", use="path", tight=False),
}


def apriori(seed, res, mi):
    rng = np.random.default_rng(seed + 7919)
    return [s.apriori_llrs(rng, r[3], mi, FRAC_A) for r in res]


def setup(H, y, nv, pilot, qm, la):
    qr, rot = prepare((H, y, nv, None, pilot, LAYERS, qm))
    la_level = s.to_levels(qr, list(la), qm)
    costs = [s.apriori_cost(v, qr, rot, FRAC_A) for v in la_level]
    prefer = [s.preferred_bit(v) for v in la_level]
    return qr, rot, la_level, costs, prefer


def integer_path(H, y, nv, qr, rot, qm, la, costs, prefer):
    return hsd_lookahead.first_path(H, y, nv, qr, rot, qm, [int(v) for v in la], FRAC_A, costs, prefer)


def options(variant, H, y, nv, la, qr, rot, qm, la_level, costs, prefer):
    design = VARIANTS[variant]
    out = dict(tight=design["tight"])
    if design["use"] == "descent":
        out["first_path"] = s.full_metric_path(qr, rot, qm, la_level, FRAC_A, costs, prefer)
    elif design["estimator"] == "integer":
        out["first_path"] = integer_path(H, y, nv, qr, rot, qm, la, costs, prefer)
    elif design["estimator"] is not None:
        tables = s.cost_tables(costs, prefer, qm, LAYERS)
        path = s.lookahead_path(qr, rot, qm, la_level, FRAC_A, tables, design["estimator"])
        out["seed" if design["use"] == "seed" else "first_path"] = path
    return out


def first_pass(args):
    # Search to the cap under every variant, and the unlimited search without look-ahead
    H, y, nv, pilot, qm, la, variants, want_unlimited, check = args
    qr, rot, la_level, costs, prefer = setup(H, y, nv, pilot, qm, la)
    done = {}
    for variant in variants:
        opts = options(variant, H, y, nv, la, qr, rot, qm, la_level, costs, prefer)
        res = search(qr, rot, qm, RADIUS, CAP, AVG, costs=costs, prefer=prefer, **opts)
        done[variant] = res.nodes if res.ending == "done" else None
    unlimited = None
    if want_unlimited:
        res = search(qr, rot, qm, RADIUS, costs=costs, prefer=prefer)
        assert res.ending == "done"
        llr = s.soft_llrs(qr, rot, res, qm, CLIP, RADIUS, la, FRAC, FRAC_A, costs, prefer)
        unlimited = (res.nodes, s.from_levels(qr, res.ml_bits, qm), llr,
                     starts(H, y, nv, la, qr, rot, qm, la_level, costs, prefer, res.d_ml))
        if check:
            # The reference must not depend on where the search starts
            path = s.full_metric_path(qr, rot, qm, la_level, FRAC_A, costs, prefer)
            other = search(qr, rot, qm, RADIUS, costs=costs, prefer=prefer, first_path=path)
            assert other.ending == "done"
            other_llr = s.soft_llrs(qr, rot, other, qm, CLIP, RADIUS, la, FRAC, FRAC_A, costs, prefer)
            point = (other.d_ml, s.from_levels(qr, other.ml_bits, qm)) == (res.d_ml, unlimited[1])
            unlimited += ((point, other_llr == llr),)
    return done, unlimited


def starts(H, y, nv, la, qr, rot, qm, la_level, costs, prefer, d_ml):
    # Whether the first-descent leaf and each look-ahead leaf are the a posteriori point
    tables = s.cost_tables(costs, prefer, qm, LAYERS)
    babai = list(rot.babai)
    babai[0] = s._leaf_choice(rot.e[0], qr.R[0][0][0], s.amplitudes(qm), tables[0][0], tables[1][0])[0]
    hits = {"slice descent": s.path_metric(qr, rot, babai, tables, qm) == d_ml}
    path = s.full_metric_path(qr, rot, qm, la_level, FRAC_A, costs, prefer)
    hits["full-metric descent"] = s.path_metric(qr, rot, path, tables, qm) == d_ml
    for name, estimator in (("look-ahead, variances", "variance"), ("look-ahead, means", "mean"),
                            ("greedy with costs", "greedy")):
        path = s.lookahead_path(qr, rot, qm, la_level, FRAC_A, tables, estimator)
        hits[name] = s.path_metric(qr, rot, path, tables, qm) == d_ml
    path = integer_path(H, y, nv, qr, rot, qm, la, costs, prefer)
    hits["look-ahead, integer"] = s.path_metric(qr, rot, path, tables, qm) == d_ml
    hits[AGREEMENT] = path[1:] == [tuple(v) for v in s.lookahead_path(
        qr, rot, qm, la_level, FRAC_A, tables, "variance")[1:]]
    return hits


def replay(args):
    H, y, nv, pilot, qm, la, variant, nodes = args
    qr, rot, la_level, costs, prefer = setup(H, y, nv, pilot, qm, la)
    opts = options(variant, H, y, nv, la, qr, rot, qm, la_level, costs, prefer)
    res = search(qr, rot, qm, RADIUS, nodes, AVG, costs=costs, prefer=prefer, **opts)
    llr = s.soft_llrs(qr, rot, res, qm, CLIP, RADIUS, la, FRAC, FRAC_A, costs, prefer)
    return s.from_levels(qr, res.ml_bits, qm), llr


def information(llrs, res):
    natural = np.concatenate([np.asarray(v, dtype=float) for v in llrs]) / (1 << FRAC)
    bits = np.concatenate([r[3] for r in res])
    return s.mutual_information(natural, bits), s.mutual_information_histogram(natural, bits)


def accuracy(workers, variants, seed, nprb, mi, check=False):
    qm = 6
    res = draw(seed, LAYERS, qm, 20, nprb)
    la = apriori(seed, res, mi)
    jobs = [(H, y, nv, pilot, qm, prior, variants, True, check) for (H, y, nv, _, pilot), prior in zip(res, la)]
    first = workers.map(first_pass, jobs, chunksize=8)
    nbits = len(res) * LAYERS * qm
    prior_mi = information([p.astype(float) for p in la], res)
    unl_nodes = np.array([f[1][0] for f in first])
    unl_err = sum(a != b for f, r in zip(first, res) for a, b in zip(f[1][1], r[3]))
    unl_mi = information([f[1][2] for f in first], res)
    print(f"64-QAM 20 dB, {len(res)} REs, a priori MI {prior_mi[0]:.3f} (histogram {prior_mi[1]:.3f})")
    print(f"{'unlimited':16s} BER {unl_err / nbits:.3e}  ratio 1.000  nodes mean {unl_nodes.mean():6.1f} "
          f"p99 {np.percentile(unl_nodes, 99):5.0f}  extrinsic MI {unl_mi[0]:.4f} (histogram {unl_mi[1]:.4f})",
          flush=True)
    for name in first[0][1][3]:
        if name == AGREEMENT:
            count = sum(f[1][3][name] for f in first)
            print(f"look-ahead integer path above the leaf equals the floating-point one on {count} of {len(res)} REs")
        else:
            print(f"{name} leaf is the a posteriori point on {np.mean([f[1][3][name] for f in first]):.3f} of REs")
    if check:
        point = sum(f[1][4][0] for f in first)
        same = sum(f[1][4][1] for f in first)
        print(f"unlimited search from the full-metric descent: same D and ML bits on {point} of {len(res)} REs, same "
              f"LLRs on {same}", flush=True)
    rows = {}
    for variant in variants:
        outcomes, cycles = run_schedule([(f[0][variant], None) for f in first], LAYERS, False)
        jobs = [(H, y, nv, pilot, qm, prior, variant, out.nodes)
                for (H, y, nv, _, pilot), prior, out in zip(res, la, outcomes)]
        finals = workers.map(replay, jobs, chunksize=8)
        err = sum(a != b for (bits, _), r in zip(finals, res) for a, b in zip(bits, r[3]))
        differ = sum(bits != f[1][1] for (bits, _), f in zip(finals, first))
        mi = information([llr for _, llr in finals], res)
        nodes = np.array([o.nodes for o in outcomes])
        endings = {e: sum(o.ending == e for o in outcomes) for e in ("done", "grant", "cut")}
        rows[variant] = (err / nbits, err / max(1, unl_err), nodes.mean(), np.percentile(nodes, 99), mi[0])
        print(f"{variant:16s} BER {err / nbits:.3e}  ratio {err / max(1, unl_err):.3f}  nodes mean "
              f"{nodes.mean():6.1f} p99 {np.percentile(nodes, 99):5.0f}  extrinsic MI {mi[0]:.4f} (histogram "
              f"{mi[1]:.4f})  REs differing {differ}  {endings}  span {cycles / len(res):.3f} cycles per RE",
              flush=True)
    return rows


def throughput(workers, variants, seed, nprb, mi):
    qm = 8
    rows = {}
    for snr in (10, 20, 30):
        res = draw(seed + snr, LAYERS, qm, snr, nprb)
        la = apriori(seed + snr, res, mi)
        jobs = [(H, y, nv, pilot, qm, prior, variants, False, False)
                for (H, y, nv, _, pilot), prior in zip(res, la)]
        first = workers.map(first_pass, jobs, chunksize=8)
        for variant in variants:
            outcomes, cycles = run_schedule([(f[0][variant], None) for f in first], LAYERS, False)
            turns = np.mean([o.turns for o in outcomes])
            nodes = [o.nodes for o in outcomes]
            rows[(snr, variant)] = (turns, cycles / len(res))
            print(f"256-QAM {snr} dB {variant:16s} turns per RE {turns:5.1f}  nodes mean {np.mean(nodes):5.1f} "
                  f"p99 {np.percentile(nodes, 99):4.0f}  cuts {sum(o.ending == 'cut' for o in outcomes)}  span "
                  f"{cycles / len(res):.3f} cycles per RE", flush=True)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--variants", nargs="*", default=list(VARIANTS), choices=list(VARIANTS))
    parser.add_argument("--nprb", type=int, default=84, help="PRBs of the two-symbol accuracy allocation")
    parser.add_argument("--throughput-nprb", type=int, default=52)
    parser.add_argument("--skip-throughput", action="store_true")
    parser.add_argument("--mi", type=float, default=MI_A, help="a priori mutual information per bit")
    parser.add_argument("--reduced", action="store_true", help="4 and 2 PRBs, for a quick check")
    parser.add_argument("--check-reference", action="store_true",
                        help="also run the unlimited search from the full-metric descent and compare")
    args = parser.parse_args()
    if args.reduced:
        args.nprb, args.throughput_nprb = 4, 2
    start = time.time()
    with Workers(args.jobs) as workers:
        accuracy(workers, args.variants, args.seed, args.nprb, args.mi, args.check_reference)
        if not args.skip_throughput:
            throughput(workers, args.variants, args.seed, args.throughput_nprb, args.mi)
    print(f"{time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
