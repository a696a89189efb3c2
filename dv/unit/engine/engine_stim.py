"""Engine loads built from the reference model's QR and rotation, and the
directed cases, each a seed kept from a search over seeded channels."""

from dataclasses import dataclass, field

import copy

import numpy as np

import hsd_model as hm
import soft_model as sm
from hsd_channel import noise_variance, random_channel, random_re
from hsd_pack import pack, zero

TIME_MASK = (1 << 24) - 1
ANY_TURNS = 3000  # node limit of the searches that judge a seed
MAX_BITS = 32
COST_MAX = (1 << 24) - 1  # a priori cost of one bit, metric units


@dataclass
class Case:
    name: str
    qr: object
    rot: object
    qm: int
    layers: int
    radius_mode: int
    unlimited: bool
    grant: int
    cap: int
    seq: int
    arrival: int = 0
    finish_by: int = 0
    avg: int = 0  # 0 takes min(cap, 64)
    origin: str = ""  # how to build the case again
    results: dict = field(default_factory=dict, repr=False)
    soft: bool = False
    post: bool = False  # a posteriori output, the hard radius
    costs: list = None  # per bit by level, k Qm + q
    prefer: list = None
    path: list = None  # first descent of a soft RE, by level
    load_rot: object = None  # rotation record with that descent
    hard_reference: bool = False  # judged against the hard search


def make_case(rng, seq, layers, qm, radius_mode=0, snr_db=20.0, grant=None, cap=512,
              H=None, y=None, order_mode=0, frac=1, clip=64, name="random"):
    if y is None:
        H, _, y, nv, _ = random_re(rng, layers, qm, snr_db, H=H)
    else:
        nv = hm.nv_field(noise_variance(layers, 2048.0, snr_db))
    qr = hm.qr_group(H, layers, order_mode)
    rot = hm.rotate(qr, y, nv, qm, frac, clip)
    unlimited = grant is None
    return Case(name, qr, rot, qm, layers, radius_mode, unlimited,
                hm.NODE_LIMIT if unlimited else grant, cap, seq)


def _cplx(pair):
    return {"re": pair[0], "im": pair[1]}


def load_bits(case):
    L = case.layers
    tag = zero("re_tag_t")
    tag["seq"] = case.seq & 0xFFFF
    tag["index"] = case.seq & 0xFFFF
    tag["arrival"] = case.arrival & TIME_MASK
    tag["alloc"] = case.seq & 0xF
    tag["grp"] = (case.seq >> 4) & 0xF
    cfg = tag["cfg"]
    cfg["layers"] = L
    cfg["qm"] = case.qm
    cfg["radius_mode"] = case.radius_mode
    cfg["unlimited"] = int(case.unlimited)
    cfg["frac"] = 1
    cfg["avg"] = average_budget(case)
    cfg["cap"] = case.cap
    cfg["clip"] = 64
    cfg["soft_en"] = int(case.soft)
    cfg["post"] = int(case.post)

    source = case.load_rot if case.soft else case.rot
    rot = zero("rot_out_t")
    rot["tag"] = tag
    for k in range(L):
        rot["yh"][k] = _cplx(source.yh[k])
        rot["babai"][k] = {"i": source.babai[k][0], "q": source.babai[k][1]}
        rot["e"][k] = _cplx(source.e[k])
        rot["ped"][k] = source.ped[k]
    if case.soft:
        for b in range(L * case.qm):
            rot["cost"][b] = case.costs[b]
        rot["prefer"] = sum(bit << b for b, bit in enumerate(case.prefer))
    rot["invn"] = case.rot.invn
    rot["lsh"] = case.rot.lsh
    rot["rclip"] = case.rot.rclip

    rent = zero("rentry_t")
    rent["grp"] = tag["grp"]
    rent["layers"] = L
    rent["sh"] = case.qr.sh
    for k in range(L):
        rent["order"][k] = case.qr.order[k]
    rent["zdiag"] = sum(1 << k for k in range(L) if case.qr.zdiag[k])
    for k in range(L):
        for j in range(L):
            rent["r"][k][j] = _cplx(case.qr.R[k][j])

    load = {"rot": rot, "rent": rent, "grant": case.grant,
            "finish_by": case.finish_by & TIME_MASK, "cap_eff": case.cap}
    return pack("eng_load_t", load)


# MODEL RESULTS

def average_budget(case):
    # A of the load, past which a budgeted RE searches in its tail
    return case.avg or min(case.cap, 64)


def run(case, radius_mode=None, limit=None):
    # Model search of the case, cached per radius code and node limit
    mode = case.radius_mode if radius_mode is None else radius_mode
    key = (mode, limit)
    if key not in case.results:
        avg = None if case.unlimited else average_budget(case)
        if case.soft and not case.hard_reference:
            case.results[key] = sm.soft_search(case.qr, case.rot, case.qm, mode, case.costs, case.prefer,
                                               node_limit=limit, avg=avg, first_path=case.path,
                                               extrinsic=not case.post)
        else:
            case.results[key] = hm.search(case.qr, case.rot, case.qm, mode, limit, avg)
    return case.results[key]


def expected(case, nodes=None, grant=None):
    limit = nodes if nodes is not None else (None if case.unlimited else grant or case.grant)
    return run(case, limit=limit)


def completion_lam(case, res):
    if case.soft and not case.post:
        lam = soft_engine_lam(case, res)
    else:
        lam = hm.engine_lam(res, case.qm, case.layers, case.radius_mode)
    return lam + [hm.DMAX] * (MAX_BITS - len(lam))


def soft_engine_lam(case, res):
    # Counter distances of the record, each reached one clipped to its sphere,
    # which moves by the bit's cost in extrinsic mode
    spheres = hm.sphere_of_bits(case.radius_mode, case.layers, case.qm)
    if spheres is None:
        return list(res.lam)
    out = []
    for b, value in enumerate(res.lam):
        if value != hm.DMAX:
            rho = res.rho[spheres[b]]
            a = case.costs[b]
            if res.ml_bits[b] == case.prefer[b]:
                bound = res.d_ml + rho + a
            else:
                bound = res.d_ml + max(0, rho - a)
            value = min(value, bound, hm.DMAX)
        out.append(value)
    return out


# SOFT INPUT

def apriori_costs(case, la, frac_a):
    # Cost and preferred bit of every bit from its a priori byte
    scale = max(1, case.rot.nv_m) << (case.rot.nv_e + 2 * case.qr.sh)
    shift = 16 + frac_a
    costs = [min(COST_MAX, (abs(max(-127, int(v))) * scale + (1 << (shift - 1))) >> shift) for v in la]
    prefer = [1 if v < 0 else 0 for v in la]
    return costs, prefer


def soft_start(case, path):
    # Rotation record of a soft RE whose first descent is the given path above
    # the leaf, with the leaf of the leaf processor and partial distances that
    # include the costs
    L, qm = case.layers, case.qm
    amps = hm.amplitudes(qm)
    cost_i, cost_q = sm.cost_tables(case.costs, case.prefer, qm, L)
    diag = [case.qr.R[k][k][0] for k in range(L)]
    syms = [None] * L
    peds = [0] * (L + 1)
    centers = [None] * L
    for k in range(L - 1, 0, -1):
        sym = tuple(path[k])
        e = hm._center(case.qr, case.rot.yh, syms, k)
        centers[k] = e
        syms[k] = sym
        peds[k] = min(hm.DMAX, peds[k + 1] + hm.increment(e, diag[k], *sym)
                      + cost_i[k][amps.index(sym[0])] + cost_q[k][amps.index(sym[1])])
    e = hm._center(case.qr, case.rot.yh, syms, 0)
    centers[0] = e
    leaf = sm._leaf_choice(e, diag[0], amps, cost_i[0], cost_q[0])
    syms[0] = leaf[0]
    peds[0] = min(hm.DMAX, peds[1] + leaf[1][leaf[3]] + leaf[2][leaf[4]])
    rot = copy.copy(case.rot)
    rot.babai = syms
    rot.e = centers
    rot.ped = peds[:L]
    return syms, rot


def make_soft(case, costs, prefer, path, post=False, hard_reference=False):
    # The same RE searched as a soft RE
    case.soft = True
    case.post = post
    case.costs = list(costs)
    case.prefer = list(prefer)
    case.hard_reference = hard_reference
    case.results = {}
    case.path, case.load_rot = soft_start(case, path)
    return case


def random_path(rng, case):
    return [tuple(int(v) for v in rng.choice(hm.AMP_TABLE[case.qm], 2)) for _ in range(case.layers)]


def lookahead(case, la, frac_a):
    tables = sm.cost_tables(case.costs, case.prefer, case.qm, case.layers)
    return sm.lookahead_path(case.qr, case.rot, case.qm, la, frac_a, tables)


def unlimited_count(case, radius_mode=None, limit=ANY_TURNS):
    # Node count of the whole tree, or None when it passes the limit
    res = run(case, radius_mode, limit)
    return res.nodes if res.ending == "done" else None


# CHANNEL SHAPES

def _lattice_point(rng, layers, qm):
    table = hm.AMP_TABLE[qm]
    return [(int(rng.choice(table)), int(rng.choice(table))) for _ in range(layers)]


def _apply(H, point):
    # H times a point given in half lattice steps, exact for integer H
    y = []
    for a in range(hm.NUM_ANT):
        re = im = 0
        for l, (t, u) in enumerate(point):
            hr, hi = H[a][l]
            re += hr * t - hi * u
            im += hr * u + hi * t
        y.append((re, im))
    return y


def _hadamard(row, col):
    return -1 if bin(row & col).count("1") % 2 else 1


def build(shape, seed, layers, qm, radius_mode=0, snr_db=20.0, grant=None, cap=512, order_mode=0,
          seq=0, name=None):
    """One RE of the named shape, drawn from its own seed.

    random         Rayleigh channel and noisy symbols
    equal_columns  two equal channel columns, so one level has a zero diagonal
    zero_column    layer 0 unseen by every antenna, a zero diagonal at level 0
    zero_rx        a zero received vector, where every point ties with its negative
    midpoint       received vector exactly halfway between two lattice points
    diagonal       power-of-two diagonal channel with the received vector on
                   the decision thresholds, so the fixed-point path is exact
    full_scale     orthogonal columns of full-scale entries with Hadamard signs,
                   so every diagonal of R is above 2^17 and 15 r needs 22 bits
    """
    rng = np.random.default_rng(seed)
    H = y = None
    if shape == "equal_columns":
        H = random_channel(rng, layers, qm)
        first, second = (int(c) for c in rng.choice(layers, 2, replace=False))
        for a in range(hm.NUM_ANT):
            H[a][second] = H[a][first]
    elif shape == "zero_column":
        H = random_channel(rng, layers, qm)
        for a in range(hm.NUM_ANT):
            H[a][0] = (0, 0)
    elif shape == "zero_rx":
        H = random_channel(rng, layers, qm)
        y = [(0, 0)] * hm.NUM_ANT
    elif shape == "midpoint":
        H = random_channel(rng, layers, qm)
        point = _lattice_point(rng, layers, qm)
        level = int(rng.integers(layers))
        t, u = point[level]
        t = t + 1 if t < max(hm.AMP_TABLE[qm]) else t - 1
        point[level] = (t, u)
        y = _apply(H, point)
    elif shape == "diagonal":
        scale = 1 << 11
        H = [[(scale if a == l else 0, 0) for l in range(layers)] for a in range(hm.NUM_ANT)]
        top = max(hm.AMP_TABLE[qm])
        point = [(int(rng.integers(-top + 1, top)) & ~1, int(rng.integers(-top + 1, top)) & ~1)
                 for _ in range(layers)]
        y = _apply(H, point)
    elif shape == "full_scale":
        top = (1 << 15) - 1
        H = [[(top * _hadamard(a, l), top * _hadamard(a, l)) for l in range(layers)] for a in range(hm.NUM_ANT)]
    elif shape != "random":
        raise ValueError(f"unknown shape {shape}")
    case = make_case(rng, seq, layers, qm, radius_mode, snr_db, grant, cap, H=H, y=y,
                     order_mode=order_mode, name=name or shape)
    case.origin = (f"shape {shape} seed {seed} L{layers} Qm{qm} radius {radius_mode} snr {snr_db} "
                   f"order {order_mode} grant {'unlimited' if grant is None else grant} cap {cap}")
    return case


# TRACE PROPERTIES

def rules_by_level(res):
    seen = {}
    for turn in res.trace:
        seen.setdefault(turn.level, set()).add(turn.rule)
    return seen


def sibling_tie(res, layers):
    # Two siblings of one parent with the same partial distance
    restarts = [0] * layers
    seen = {}
    for turn in res.trace:
        if turn.sym is not None:
            key = (turn.level, restarts[turn.level], turn.ped)
            if seen.setdefault(key, turn.sym) != turn.sym:
                return True
        if turn.rule == "descend":
            restarts[turn.level - 1] += 1
    return False


def leaf_tie(res):
    # A later leaf at exactly the ML distance of its time
    d_ml = None
    for turn in res.trace:
        if turn.rule == "leaf":
            if d_ml is not None and turn.ped == d_ml:
                return True
            d_ml = turn.ped if d_ml is None else min(d_ml, turn.ped)
    return False


def armed_tie(case, res):
    # A later leaf at the ML distance that lowers a counter distance of an armed sphere to exactly D, so the
    # sphere stays armed where a radius of 0 would have clipped it
    spheres = hm.sphere_of_bits(case.radius_mode, case.layers, case.qm)
    if spheres is None:
        return False
    d_ml = None
    for n, turn in enumerate(res.trace):
        if turn.rule != "leaf":
            continue
        if d_ml is not None and turn.ped == d_ml:
            before = run(case, limit=case.layers + n - 1)
            after = run(case, limit=case.layers + n)
            for s in set(spheres):
                down = [after.lam[b] for b, owner in enumerate(spheres) if owner == s and after.lam[b] < before.lam[b]]
                if before.armed[s] and down and min(down) == after.d_ml:
                    return True
        d_ml = turn.ped if d_ml is None else min(d_ml, turn.ped)
    return False


def other_scheme(radius_mode):
    return radius_mode + 1 if radius_mode % 2 == 0 else radius_mode - 1


def _outcome(case, res, radius_mode):
    return res.nodes, hm.engine_lam(res, case.qm, case.layers, radius_mode)


def has_property(case, prop):
    """Whether the model's unlimited search of the case shows the property."""
    if prop.startswith("turns_over_"):
        # Budgeted search ended by its grant, past the given count
        over = int(prop[len("turns_over_"):])
        return run(case, limit=over + 1).ending == "grant"
    if prop == "ends_at_grant":
        return run(case, limit=case.grant).ending == "grant"
    count = unlimited_count(case)
    if count is None:
        return False
    res = run(case, limit=ANY_TURNS)
    trace = res.trace
    if prop == "column_skip":
        return any(t.cleared_cols and t.skipped for t in trace)
    if prop == "row_skip":
        return any(t.cleared_rows and t.skipped for t in trace)
    if prop == "column_and_row_skip":
        return any(t.cleared_cols and t.cleared_rows and t.skipped for t in trace)
    if prop == "prune_every_level":
        seen = rules_by_level(res)
        return all("up" in seen.get(k, ()) and (k == 0 or "skip" in seen.get(k, ()))
                   for k in range(case.layers))
    if prop == "sibling_tie":
        return sibling_tie(res, case.layers)
    if prop == "leaf_tie":
        return leaf_tie(res)
    if prop == "armed_tie":
        return armed_tie(case, res)
    if prop == "zero_diagonal":
        # Several symbols tried at a level whose increments all tie, or several
        # leaves whose counter-symbols all tie
        zero_levels = [k for k in range(case.layers) if case.qr.zdiag[k]]
        if 0 in zero_levels:
            return sum(t.rule == "leaf" for t in trace) > 1
        return len({(t.level, t.sym) for t in trace if t.level in zero_levels and t.sym is not None}) > 1
    if prop == "fixed_prunes":
        full = unlimited_count(case, hm.RADIUS_NONE)
        return full is not None and count < full
    if prop in ("adaptive_prunes", "schemes_differ"):
        # The radius clips the completion and prunes more than fixed clipping
        fixed = unlimited_count(case, hm.RADIUS_FIXED)
        acts = (hm.engine_lam(res, case.qm, case.layers, case.radius_mode) != res.lam
                and fixed is not None and count < fixed)
        if prop == "adaptive_prunes" or not acts:
            return acts

        # and the other schedule of the same spheres ends differently
        other = run(case, other_scheme(case.radius_mode), ANY_TURNS)
        return (other.ending == "done"
                and _outcome(case, res, case.radius_mode) != _outcome(case, other, other_scheme(case.radius_mode)))
    if prop.startswith("turns_within_"):
        low, high = (int(v) for v in prop[len("turns_within_"):].split("_"))
        return low <= count <= high
    if prop == "whole_tree":
        return True
    raise ValueError(f"unknown property {prop}")


@dataclass
class Directed:
    name: str
    prop: str
    shape: str
    seed: int
    layers: int
    qm: int
    radius_mode: int = 0
    snr_db: float = 20.0
    grant: int = None  # None: unlimited
    cap: int = 512
    order_mode: int = 0

    def case(self, seq):
        return build(self.shape, self.seed, self.layers, self.qm, self.radius_mode, self.snr_db, self.grant,
                     self.cap, self.order_mode, seq, self.name)


def find_seed(entry, start=0, tries=3000):
    # First seed from start whose case shows the entry's property
    for seed in range(start, start + tries):
        entry.seed = seed
        if has_property(entry.case(0), entry.prop):
            return seed
    return None


# DIRECTED CASES
# Each seed is the first one from 0 that shows the property on the model, as
# find_cases.py reports; a test fails when its case no longer shows it.

SKIPPING = [
    Directed("skip_column_64", "column_skip", "random", 2, 3, 6, 0, 15.0),
    Directed("skip_row_fixed", "row_skip", "random", 2, 3, 8, 1, 10.0),
    Directed("skip_both_256", "column_and_row_skip", "random", 6, 2, 8, 0, 20.0),
    Directed("skip_both_16", "column_and_row_skip", "random", 2, 4, 4, 1, 10.0),
    Directed("skip_both_adaptive", "column_and_row_skip", "random", 33, 3, 6, 4, 15.0),
]

PRUNING = [
    Directed("prune_16", "prune_every_level", "random", 37, 4, 4, 0, 10.0),
    Directed("prune_64", "prune_every_level", "random", 37, 4, 6, 0, 15.0),
    Directed("prune_64_fixed", "prune_every_level", "random", 109, 4, 6, 1, 20.0),
    Directed("prune_16_adaptive", "prune_every_level", "random", 599, 4, 4, 5, 10.0),
]

TIES = [
    Directed("tie_zero_rx_16", "sibling_tie", "zero_rx", 0, 2, 4, 0, 20.0),
    Directed("tie_zero_rx_leaf", "leaf_tie", "zero_rx", 0, 2, 2, 0, 20.0),
    Directed("tie_midpoint_leaf", "leaf_tie", "midpoint", 11, 2, 4, 0, 20.0),
    Directed("tie_diagonal_16", "sibling_tie", "diagonal", 0, 3, 4, 0, 20.0),
    Directed("tie_diagonal_leaf", "leaf_tie", "diagonal", 0, 2, 6, 1, 20.0),
    Directed("tie_diagonal_adaptive", "sibling_tie", "diagonal", 0, 2, 4, 6, 20.0),
] + [Directed(f"tie_armed_{code}", "armed_tie", "zero_rx", 0, 2, 4, code, 20.0) for code in range(2, 8)]

ZERO_DIAGONAL = [
    Directed("zdiag_2x16", "zero_diagonal", "equal_columns", 0, 2, 4, 0, 20.0),
    Directed("zdiag_3xqpsk", "zero_diagonal", "equal_columns", 0, 3, 2, 1, 20.0),
    Directed("zdiag_4x16", "zero_diagonal", "equal_columns", 0, 4, 4, 4, 20.0),
    Directed("zdiag_2x256", "zero_diagonal", "equal_columns", 0, 2, 8, 0, 25.0),
    Directed("zdiag_3x64_sorted", "zero_diagonal", "equal_columns", 0, 3, 6, 7, 20.0, order_mode=1),
    Directed("zdiag_leaf_16", "zero_diagonal", "zero_column", 0, 2, 4, 0, 20.0),
    Directed("zdiag_leaf_64", "zero_diagonal", "zero_column", 0, 4, 6, 5, 20.0),
]

# Codes 2 and 3 differ only in re-arming spheres that a new ML point did not
# set, and with one sphere there are none, so only codes 4 to 7 need REs on
# which the two schedules end differently
RADIUS = [
    Directed("radius_none", "column_skip", "random", 2, 3, 4, 0, 10.0),
    Directed("radius_fixed", "fixed_prunes", "random", 3, 3, 4, 1, 10.0),
] + [Directed(f"radius_{code}_l{layers}q{qm}", "adaptive_prunes" if code < 4 else "schemes_differ", "random",
              seed, layers, qm, code, 10.0)
     for code, layers, qm, seed in [(2, 3, 4, 0), (3, 3, 4, 0), (4, 3, 4, 14), (5, 3, 4, 14), (6, 3, 4, 14),
                                    (7, 3, 4, 14), (2, 2, 6, 0), (3, 2, 6, 0), (4, 4, 2, 10), (5, 4, 2, 6),
                                    (6, 2, 6, 123), (7, 2, 6, 123)]]

EXTREMES = [
    Directed("big_256", "turns_within_40_2500", "random", 378, 4, 8, 0, 30.0),
    Directed("big_256_adaptive", "turns_within_40_600", "random", 0, 4, 8, 4, 25.0),
    Directed("big_256_fixed", "turns_within_40_600", "random", 210, 4, 8, 1, 25.0),
    Directed("qpsk_1", "whole_tree", "random", 0, 1, 2, 0, 5.0),
    Directed("qpsk_1_adaptive", "whole_tree", "random", 0, 1, 2, 3, 5.0),
    Directed("qpsk_1_budget", "whole_tree", "random", 0, 1, 2, 6, 5.0, grant=1, cap=1),
]

# Diagonals of R above 2^17, where the odd multiples 13 r and 15 r take all 22 bits
FULL_SCALE = [
    Directed("full_scale_256", "whole_tree", "full_scale", 0, 2, 8, 0, 20.0),
    Directed("full_scale_256_fixed", "whole_tree", "full_scale", 0, 3, 8, 1, 20.0),
]

# Trees past the grant, so the cap ends the search in mid-tree
CAPPED = [
    Directed(f"cap_{code}", "ends_at_grant", "random", seed, layers, qm, code, snr, grant=cap, cap=cap)
    for code, layers, qm, snr, cap, seed in [(0, 4, 6, 10.0, 20, 0), (1, 4, 8, 15.0, 60, 0), (2, 3, 6, 10.0, 33, 0),
                                             (5, 4, 4, 5.0, 47, 0), (6, 2, 8, 10.0, 25, 4), (7, 4, 8, 15.0, 12, 0)]
]

# Trees past the grant, so a finish-by time of a few hundred cycles cuts them
FINISH_BY = [
    Directed(f"cut_{code}", "turns_over_400", "random", seed, layers, qm, code, 5.0, grant=400, cap=512)
    for code, layers, qm, seed in [(0, 4, 8, 0), (3, 4, 6, 1), (4, 3, 8, 1), (7, 4, 4, 5)]
]

# Whole trees long enough to keep four contexts busy at once
BUSY = [
    Directed(f"busy_{n}", "turns_within_120_500", "random", seed, layers, qm, code, snr)
    for n, (layers, qm, code, snr, seed) in enumerate([(4, 8, 4, 25.0, 0), (3, 6, 7, 15.0, 0), (4, 4, 1, 10.0, 2),
                                                        (3, 8, 2, 10.0, 3), (4, 6, 0, 20.0, 181),
                                                        (3, 8, 5, 20.0, 5), (4, 4, 6, 10.0, 1), (3, 6, 3, 5.0, 3)])
]

ALL_DIRECTED = {"skipping": SKIPPING, "pruning": PRUNING, "ties": TIES, "zero_diagonal": ZERO_DIAGONAL,
                "radius": RADIUS, "extremes": EXTREMES, "full_scale": FULL_SCALE,
                "capped": CAPPED, "finish_by": FINISH_BY, "busy": BUSY}
