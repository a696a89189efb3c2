"""Finds the seed of every directed engine case on the reference model, and
cross-checks the model's search with the second implementation.

    python find_cases.py            first seed of every directed case
    python find_cases.py --missing  first seed of the cases kept without one
    python find_cases.py --check    whether every kept seed still shows its property
    python find_cases.py --compare N --seed S
                                    N random REs through both searches
"""

import argparse
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [HERE, os.path.join(HERE, "..", ".."), os.path.join(HERE, "..", "..", "model")]

import engine_ref  # noqa: E402
import engine_stim as stim  # noqa: E402
import hsd_model as hm  # noqa: E402


def find_all(check_only, missing_only):
    bad = 0
    for group, entries in stim.ALL_DIRECTED.items():
        for entry in entries:
            kept = entry.seed
            if missing_only and kept >= 0:
                continue
            if check_only:
                ok = stim.has_property(entry.case(0), entry.prop)
                bad += not ok
                print(f"{group:14} {entry.name:24} seed {kept:6} {'ok' if ok else 'LOST ' + entry.prop}")
                continue
            seed = stim.find_seed(entry)
            bad += seed is None
            note = "" if seed == kept else f"  (table has {kept})"
            print(f"{group:14} {entry.name:24} seed {seed}{note}")
            entry.seed = kept
    return bad


def differences(model, second, layers, qm, mode):
    fields = [name for name in ("nodes", "ending", "d_ml", "ml_bits", "lam")
              if getattr(model, name) != getattr(second, name)]
    spheres = len(second.rho)
    if list(model.rho[:spheres]) != second.rho or list(model.armed[:spheres]) != second.armed:
        fields.append("spheres")
    if hm.engine_lam(model, qm, layers, mode) != engine_ref.engine_lam(second, qm, layers, mode):
        fields.append("engine_lam")
    turns = [tuple(t) for t in model.trace]
    other = [tuple(t) for t in second.trace]
    if turns != other:
        index = next((i for i, pair in enumerate(zip(turns, other)) if pair[0] != pair[1]),
                     min(len(turns), len(other)))
        fields.append(f"turn {index}")
    return fields


def compare(count, seed):
    rng = np.random.default_rng(seed)
    rnd = random.Random(seed)
    bad = 0
    for n in range(count):
        layers = rnd.choice([1, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        mode = rnd.randrange(8)
        snr = rnd.choice([0.0, 5.0, 10.0, 20.0, 30.0])
        shape = rnd.choice(["random", "random", "equal_columns", "zero_column", "zero_rx", "midpoint", "diagonal"])
        if layers == 1 and shape == "equal_columns":
            shape = "random"
        limit = None if rnd.random() < 0.5 else rnd.randint(layers, 300)
        case = stim.build(shape, int(rng.integers(1 << 30)), layers, qm, mode, snr,
                          order_mode=rnd.choice([0, 1]))
        model = hm.search(case.qr, case.rot, qm, mode, limit)
        second = engine_ref.search(case.qr, case.rot, qm, mode, limit)
        fields = differences(model, second, layers, qm, mode)
        if fields:
            bad += 1
            print(f"RE {n}: {case.origin} limit {limit}: {', '.join(fields)}")
    print(f"{count} REs, {bad} differ")
    return bad


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--missing", action="store_true")
    parser.add_argument("--compare", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.compare:
        return int(compare(args.compare, args.seed) > 0)
    return int(find_all(args.check, args.missing) > 0)


if __name__ == "__main__":
    sys.exit(main())
