import os
import sys
from fractions import Fraction
from math import floor
from types import SimpleNamespace

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hsd_model as m  # noqa: E402
import soft_model as s  # noqa: E402
from hsd_channel import random_re  # noqa: E402

FRAC = 3
EXACT_CASES = [(4, 4, 40), (2, 6, 100), (2, 8, 30)]


def _cfg(layers, qm, radius_mode=m.RADIUS_NONE, order_mode=m.ORDER_NATURAL, post=False, frac=FRAC, frac_a=FRAC,
         clip=127, avg=None):
    return m.Config(layers, qm, order_mode, radius_mode, frac, clip, avg, soft=True, post=post, apr_frac=frac_a)


def _draw(rng, layers, qm, snr, mi=0.5, order_mode=m.ORDER_NATURAL, frac_a=FRAC):
    H, symbols, y, nv, sigma2 = random_re(rng, layers, qm, snr)
    bits = [b for t, u in symbols for b in m.symbol_bits(qm, t, u)]
    la = [int(v) for v in s.apriori_llrs(rng, bits, mi, frac_a)]
    qr = m.qr_group(H, layers, order_mode)
    rot = m.rotate(qr, y, nv, qm, FRAC, 127)
    la_level, costs, prefer = m.apriori_inputs(qr, rot, la, qm, frac_a)
    return SimpleNamespace(H=H, y=y, nv=nv, sigma2=sigma2, bits=bits, la=la, qr=qr, rot=rot, la_level=la_level,
                           costs=costs, prefer=prefer)


def _exhaustive(qr, rot, qm, la_level, frac_a, ml_bits):
    # Every lattice point in the integer metric, with the a priori cost of each bit formed from the bytes here
    size = qr.layers
    amps = np.array(m.amplitudes(qm), dtype=np.int64)
    side = len(amps)
    unit = rot.nv_m << (rot.nv_e + 2 * qr.sh)
    cost = [min((1 << 24) - 1, floor(Fraction(abs(v) * unit, 1 << (16 + frac_a)) + Fraction(1, 2))) for v in la_level]
    dimension = np.array([m.symbol_bits(qm, a, a)[0::2] for a in m.amplitudes(qm)], dtype=np.int64)
    sym_t = np.zeros((1, size), dtype=np.int64)
    sym_u = np.zeros((1, size), dtype=np.int64)
    metric = np.zeros(1, dtype=np.int64)
    for k in range(size - 1, -1, -1):
        e_re = np.full(len(metric), rot.yh[k][0], dtype=np.int64)
        e_im = np.full(len(metric), rot.yh[k][1], dtype=np.int64)
        for j in range(k + 1, size):
            r_re, r_im = qr.R[k][j]
            e_re -= r_re * sym_t[:, j] - r_im * sym_u[:, j]
            e_im -= r_re * sym_u[:, j] + r_im * sym_t[:, j]
        r = qr.R[k][k][0]

        # Cost of each amplitude: the bits of the dimension that differ from the sign of their L_A
        cost_t = np.zeros(side, dtype=np.int64)
        cost_u = np.zeros(side, dtype=np.int64)
        for q in range(qm):
            b = k * qm + q
            differ = dimension[:, q // 2] != (1 if la_level[b] < 0 else 0)
            (cost_t if q % 2 == 0 else cost_u)[differ] += cost[b]
        a = ((e_re[:, None] - r * amps[None, :]) ** 2 >> 16) + cost_t[None, :]
        b = ((e_im[:, None] - r * amps[None, :]) ** 2 >> 16) + cost_u[None, :]
        metric = (metric[:, None, None] + a[:, :, None] + b[:, None, :]).reshape(-1)
        sym_t = np.repeat(sym_t, side * side, axis=0)
        sym_u = np.repeat(sym_u, side * side, axis=0)
        sym_t[:, k] = np.tile(np.repeat(amps, side), len(metric) // (side * side))
        sym_u[:, k] = np.tile(np.tile(amps, side), len(metric) // (side * side))
    metric = np.minimum(m.DMAX, metric)
    bits = np.zeros((len(metric), size * qm), dtype=np.int8)
    for k in range(size):
        bits[:, k * qm:(k + 1) * qm:2] = dimension[np.searchsorted(amps, sym_t[:, k])]
        bits[:, k * qm + 1:(k + 1) * qm:2] = dimension[np.searchsorted(amps, sym_u[:, k])]
    d_min = int(metric.min())
    points = [list(map(int, bits[p])) for p in np.flatnonzero(metric == d_min)]
    lam = [int(metric[bits[:, b] != ml_bits[b]].min()) for b in range(size * qm)]
    return d_min, points, lam


def _round_half_up(value):
    return floor(value + Fraction(1, 2))


def _aligned(la, frac, frac_a):
    # L_A in steps of 2^-F, the magnitude rounded half away from zero
    if frac >= frac_a:
        return la * 2 ** (frac - frac_a)
    magnitude = _round_half_up(Fraction(abs(la), 1 << (frac_a - frac)))
    return -magnitude if la < 0 else magnitude


# MUTUAL INFORMATION AND A PRIORI LLRS


def test_j_function():
    assert s.j_function(0.0) == 0.0
    values = [s.j_function(x) for x in np.linspace(0.1, 8, 40)]
    assert all(b > a for a, b in zip(values, values[1:]))
    assert values[-1] > 0.99
    for mi in (0.1, 0.5, 0.9):
        assert abs(s.j_function(s.j_inverse(mi)) - mi) < 1e-9


@pytest.mark.parametrize("mi", [0.2, 0.5, 0.8])
def test_generator_hits_mutual_information(mi):
    rng = np.random.default_rng(int(mi * 100))
    bits = rng.integers(0, 2, 60000)
    la = s.apriori_llrs(rng, bits, mi, FRAC)
    assert la.min() >= -s.LA_MAX and la.max() <= s.LA_MAX
    natural = la / (1 << FRAC)
    assert abs(s.mutual_information(natural, bits) - mi) < 0.01
    assert abs(s.mutual_information_histogram(natural, bits) - mi) < 0.02

    # Sign of the sent bit and the consistent mean
    sigma = s.j_inverse(mi)
    signed = natural * (1 - 2 * bits)
    assert abs(signed.mean() - sigma * sigma / 2) < 0.05
    assert abs(signed.std() - sigma) < 0.05


def test_generator_saturates():
    rng = np.random.default_rng(5)
    bits = np.array([0, 1] * 2000)
    la = s.apriori_llrs(rng, bits, 0.999, FRAC)
    assert la.max() == s.LA_MAX and la.min() == -s.LA_MAX
    assert ((la > 0) == (bits == 0)).all()


def test_mutual_information_estimators():
    rng = np.random.default_rng(6)
    bits = rng.integers(0, 2, 20000)
    assert abs(s.mutual_information(np.zeros(len(bits)), bits)) < 1e-12
    assert s.mutual_information(40.0 * (1 - 2 * bits), bits) > 0.999
    assert s.mutual_information(-40.0 * (1 - 2 * bits), bits) < -10
    assert s.mutual_information_histogram(-40.0 * (1 - 2 * bits), bits) > 0.99


# COSTS AND PREFERRED BITS


def test_cost_in_metric_units():
    rng = np.random.default_rng(7)
    for i in range(60):
        frac_a = i % 4
        case = _draw(rng, 4, 6, float(rng.uniform(5, 30)), frac_a=frac_a)
        rot, qr = case.rot, case.qr
        # One metric unit is 2^(16 - 2 sh) / sigma^2 in natural units
        unit = Fraction(1 << 16, rot.nv_m << (rot.nv_e + 2 * qr.sh))
        for la, cost in zip(case.la_level, case.costs):
            assert cost == min((1 << 24) - 1, _round_half_up(Fraction(abs(la), 1 << frac_a) / unit))
        assert m.apriori_cost(0, qr, rot, frac_a) == 0


def test_cost_saturates():
    # A large noise variance and group exponent push |L_A| past 24 bits
    qr = SimpleNamespace(sh=15)
    rot = SimpleNamespace(nv_m=4095, nv_e=15)
    assert m.apriori_cost(127, qr, rot, 0) == (1 << 24) - 1
    assert m.apriori_cost(-128, qr, rot, 3) == (1 << 24) - 1
    small = SimpleNamespace(nv_m=0x800, nv_e=0)
    flat = SimpleNamespace(sh=0)
    # 2^11 x |L_A| / 2^16 rounds half up: 16 gives 0.5, 15 gives 0.47
    assert m.apriori_cost(16, flat, small, 0) == 1
    assert m.apriori_cost(15, flat, small, 0) == 0
    assert m.apriori_cost(-16, flat, small, 0) == 1


def test_minus_128_is_read_as_minus_127():
    qr = SimpleNamespace(sh=3)
    rot = SimpleNamespace(nv_m=1234, nv_e=5)
    for frac_a in range(4):
        assert m.apriori_cost(-128, qr, rot, frac_a) == m.apriori_cost(-127, qr, rot, frac_a)
        assert m.apriori_cost(-128, qr, rot, frac_a) == m.apriori_cost(127, qr, rot, frac_a)
    assert m.read_apriori(-128) == -127 and m.read_apriori(127) == 127 and m.read_apriori(0) == 0
    with pytest.raises(ValueError):
        m.read_apriori(128)
    with pytest.raises(ValueError):
        m.read_apriori(-129)


def test_preferred_bit_and_cost_tables():
    assert m.preferred_bit(5) == 0 and m.preferred_bit(-1) == 1 and m.preferred_bit(0) == 0
    qm = 6
    costs = [3, 5, 7, 11, 13, 17]
    prefer = [0, 1, 1, 0, 0, 1]
    tables = m.cost_tables(costs, prefer, qm, 1)
    for t in m.amplitudes(qm):
        for u in m.amplitudes(qm):
            bits = m.symbol_bits(qm, t, u)
            want = sum(c for c, b, p in zip(costs, bits, prefer) if b != p)
            assert s.symbol_cost((t, u), 0, tables, qm) == want


def test_apriori_inputs_follow_the_layer_order():
    rng = np.random.default_rng(8)
    H, _, y, nv, _ = random_re(rng, 3, 4, 15)
    qr = m.qr_group(H, 3, m.ORDER_SORTED)
    rot = m.rotate(qr, y, nv, 4, FRAC, 127)
    la = list(range(-60, -60 + 12 * 10, 10))
    la_level, costs, prefer = m.apriori_inputs(qr, rot, la, 4, FRAC)
    for k, layer in enumerate(qr.order):
        assert la_level[k * 4:(k + 1) * 4] == la[layer * 4:(layer + 1) * 4]
    assert prefer == [1 if v < 0 else 0 for v in la_level]
    with pytest.raises(ValueError):
        m.apriori_inputs(qr, rot, la[:-1], 4, FRAC)


# SELECTION


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_selection_keeps_flags_on_lower_bounds(qm):
    # The column and row bounds, the choice and its ties, written from the rule over the symbols left
    rng = np.random.default_rng(40 + qm)
    side = 1 << (qm // 2)
    amps = m.amplitudes(qm)
    patterns = [m.AMP_INDEX[qm][a] for a in amps]
    kept = cleared = 0
    for trial in range(150):
        r = int(rng.integers(1 << 10, 1 << 14))
        e = tuple(int(rng.integers(-side * r, side * r + 1)) for _ in range(2))
        above = int(rng.integers(0, 1 << 12))
        cost_i = [int(v) for v in rng.integers(0, 1 << int(rng.integers(1, 14)), side)]
        cost_q = [int(v) for v in rng.integers(0, 1 << int(rng.integers(1, 14)), side)]
        zi = m.zigzag(e[0], r, side)
        zq = m.zigzag(e[1], r, side)
        excluded = None
        if trial % 2:
            excluded = (zi[int(rng.integers(0, side))], zq[int(rng.integers(0, side))])
        level = m._Level(e, r, amps, patterns, above, cost_i, cost_q, excluded)
        az = [m.dist1(e[0], r, t) for t in zi]
        bz = [m.dist1(e[1], r, u) for u in zq]
        ca = [cost_i[amps.index(t)] for t in zi]
        cb = [cost_q[amps.index(u)] for u in zq]
        ex = (-1, -1) if excluded is None else (zi.index(excluded[0]), zq.index(excluded[1]))
        given = set() if excluded is None else {ex}
        if excluded is None:
            given.add((0, 0))
        cols = set(range(side))
        rows = set(range(side))
        while True:
            # Thresholds that some bounds meet and others do not
            scale = above + int(rng.integers(0, 1 << 17))
            col_table = [int(rng.integers(0, scale)) for _ in range(side)]
            row_table = [int(rng.integers(0, scale)) for _ in range(side)]
            base = int(rng.integers(0, scale))
            level.base = base

            # The rows a column still holds start after the last symbol given out, the excluded one passed over
            def first_row(i):
                taken = [j for j in range(side) if (i, j) in given and (i, j) != ex]
                start = max(taken) + 1 if taken else 0
                rest = [j for j in range(start, side) if (i, j) != ex]
                return rest

            minima = []
            for i in sorted(cols):
                rest = first_row(i)
                if rest:
                    j0 = rest[0]
                    bound = above + az[i] + bz[j0] + ca[i] + min(cb[j] for j in range(j0, side))
                    if bound < base or bound < col_table[patterns[amps.index(zi[i])]]:
                        minima.append((az[i] + bz[j0], i, j0))
                        continue
                cols.discard(i)
            for j in sorted(rows):
                holding = [i for i in range(side) if j in first_row(i)]
                if holding:
                    i0 = holding[0]
                    bound = above + az[i0] + bz[j] + cb[j] + min(ca[i] for i in holding)
                    if bound < base or bound < row_table[patterns[amps.index(zq[j])]]:
                        minima.append((az[i0] + bz[j], i0, j))
                        continue
                rows.discard(j)

            level.select(col_table, row_table)
            assert sorted(level.cols) == sorted(cols) and sorted(level.rows) == sorted(rows), trial
            if not minima:
                assert level.ready is None
                break
            _, i, j = min(minima)
            want = min(m.DMAX, above + az[i] + bz[j] + ca[i] + cb[j])
            assert level.ready == (i, j, want), trial
            for k in range(j + 1):
                given.add((i, k))
            level.ready = None
            kept += len(cols) + len(rows)
        cleared += side * 2 - len(cols) - len(rows)
    assert kept > 100 and cleared > 100


# LEAF


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_leaf_takes_the_cheapest_amplitude(qm):
    rng = np.random.default_rng(20 + qm)
    side = 1 << (qm // 2)
    amps = m.amplitudes(qm)
    ties = 0
    for trial in range(400):
        r = int(rng.integers(1, 1 << 18)) if trial % 10 else 0
        e = tuple(int(rng.integers(-(side + 2) * max(r, 1), (side + 2) * max(r, 1) + 1)) for _ in range(2))
        if trial % 4 == 0:
            # Costs that tie with the distance of a neighbour
            cost_i = [0] * side
            cost_q = [0] * side
            slice_t = m.slice_amp(e[0], r, side)
            near = [a for a in amps if abs(a - slice_t) == 2]
            gap = m.dist1(e[0], r, near[0]) - m.dist1(e[0], r, slice_t)
            cost_i[amps.index(slice_t)] = gap
        else:
            cost_i = [int(v) for v in rng.integers(0, 1 << int(rng.integers(1, 30)), side)]
            cost_q = [int(v) for v in rng.integers(0, 1 << int(rng.integers(1, 30)), side)]
        leaf = m._leaf_choice(e, r, amps, cost_i, cost_q)
        for part, x, cost in ((0, e[0], cost_i), (1, e[1], cost_q)):
            order = m.zigzag(x, r, side)
            full = [min(m.DMAX, m.dist1(x, r, a)) + cost[amps.index(a)] for a in order]
            want = order[full.index(min(full))]
            ties += full.count(min(full)) > 1
            assert leaf.sym[part] == want, (trial, part)
        assert m._leaf_choice(e, r, amps).sym == (m.slice_amp(e[0], r, side), m.slice_amp(e[1], r, side))
    assert ties > 10


# SOFT SEARCH


def test_zero_prior_search_is_the_hard_search():
    # Every radius code, budgeted with a tail and unlimited, from the first descent and with it as the given path
    rng = np.random.default_rng(12)
    shapes = [(4, 4), (2, 6), (4, 6), (3, 8), (1, 4), (4, 2)]
    for i in range(48):
        layers, qm = shapes[i % len(shapes)]
        H, _, y, nv, _ = random_re(rng, layers, qm, (10, 20, 30)[i % 3])
        qr = m.qr_group(H, layers, i % 2)
        rot = m.rotate(qr, y, nv, qm, FRAC, 127)
        radius = i % 8
        avg, cap = [(None, None), (layers + 12, 40), (64, 512), (layers, 24)][i % 4]
        hard = m.search(qr, rot, qm, radius, cap, avg)
        zero = [0] * (layers * qm)
        for first_path, extrinsic in ((None, True), (rot.babai, True), (rot.babai, False)):
            soft = m.search(qr, rot, qm, radius, cap, avg, costs=zero, prefer=zero, first_path=first_path,
                            extrinsic=extrinsic)
            assert (soft.nodes, soft.ending, soft.d_ml, soft.ml_bits, soft.lam, soft.rho, soft.armed, soft.tail) == \
                   (hard.nodes, hard.ending, hard.d_ml, hard.ml_bits, hard.lam, hard.rho, hard.armed, hard.tail), i
            assert soft.trace == hard.trace, i


@pytest.mark.parametrize("layers,qm,count", EXACT_CASES)
def test_unlimited_soft_search_is_exhaustive(layers, qm, count):
    # D, the ML point and every counter distance of the integer metric with costs, and a posteriori LLRs against
    # floating-point max-log with the same a priori
    rng = np.random.default_rng(100 * layers + qm)
    ties = near = total = 0
    for i in range(count):
        frac_a = (FRAC, 1, 0)[i % 3]
        case = _draw(rng, layers, qm, (10, 20, 30)[i % 3], (0.5, 0.2, 0.9)[i % 3], i % 2, frac_a)
        cfg = _cfg(layers, qm, order_mode=i % 2, post=True, frac_a=frac_a)
        det = m.detect(case.H, case.y, case.nv, cfg, la=case.la)
        res = det.res
        assert res.ending == "done"
        d_min, points, lam = _exhaustive(case.qr, case.rot, qm, case.la_level, frac_a, res.ml_bits)
        assert res.d_ml == d_min, i
        assert res.ml_bits in points, i
        assert res.lam == lam, i
        ties += len(points) > 1

        # The same from the slices, and with the Euclidean bounds of the study
        for first_path, tight in ((None, True), (None, False), (det.first_path, False)):
            other = m.search(case.qr, case.rot, qm, m.RADIUS_NONE, costs=case.costs, prefer=case.prefer,
                             first_path=first_path, tight=tight)
            assert other.d_ml == d_min and other.lam == lam and other.ml_bits in points, i

        want = s.maxlog_apriori_float(case.H, case.y, case.sigma2, qm, layers, np.array(case.la) / (1 << frac_a))
        want = np.clip(np.rint(want * (1 << FRAC)), -127, 127)
        near += int((np.abs(np.array(det.llr) - want) <= 1).sum())
        total += len(det.llr)
    print(f"{ties} of {count} tied, {near / total:.4f} of a posteriori LLRs within one LSB")
    assert near >= 0.99 * total


@pytest.mark.parametrize("layers,qm,radius", [(4, 4, m.RADIUS_FIXED), (2, 6, m.RADIUS_NONE), (4, 6, m.RADIUS_FIXED)])
def test_first_path_and_seed_keep_the_answer(layers, qm, radius):
    rng = np.random.default_rng(13 + qm)
    for i in range(16):
        case = _draw(rng, layers, qm, 20)
        tables = m.cost_tables(case.costs, case.prefer, qm, layers)
        path = s.lookahead_path(case.qr, case.rot, qm, case.la_level, FRAC, tables,
                                ("variance", "mean", "greedy")[i % 3])
        kwargs = dict(costs=case.costs, prefer=case.prefer)
        plain = m.search(case.qr, case.rot, qm, radius, **kwargs)
        want = m.soft_llrs(case.qr, case.rot, plain, qm, 127, radius, case.la, FRAC, FRAC, case.costs, case.prefer)
        for res in (m.search(case.qr, case.rot, qm, radius, seed=path, **kwargs),
                    m.search(case.qr, case.rot, qm, radius, first_path=path, **kwargs)):
            assert res.ending == "done"
            assert res.d_ml == plain.d_ml, i
            got = m.soft_llrs(case.qr, case.rot, res, qm, 127, radius, case.la, FRAC, FRAC, case.costs, case.prefer)
            assert got == want, i


def test_first_turn_is_the_first_descent_leaf():
    rng = np.random.default_rng(16)
    for i in range(30):
        layers, qm = [(4, 6), (2, 8), (3, 4)][i % 3]
        case = _draw(rng, layers, qm, 15)
        det = m.detect(case.H, case.y, case.nv, _cfg(layers, qm, m.RADIUS_PER_LAYER_S1), node_limit=64,
                       la=case.la)
        path = det.first_path
        tables = m.cost_tables(case.costs, case.prefer, qm, layers)

        # Slices above the leaf, the leaf by the leaf rule, and the metric summed level by level
        for k in range(layers - 1, 0, -1):
            e = m._center(case.qr, case.rot.yh, path, k)
            side = 1 << (qm // 2)
            assert path[k] == (m.slice_amp(e[0], case.qr.R[k][k][0], side),
                               m.slice_amp(e[1], case.qr.R[k][k][0], side)), i
        center = m._center(case.qr, case.rot.yh, path, 0)
        amps = m.amplitudes(qm)
        side = len(amps)
        leaf = []
        for x, cost in zip(center, tables):
            order = m.zigzag(x, case.qr.R[0][0][0], side)
            full = [m.dist1(x, case.qr.R[0][0][0], a) + cost[0][amps.index(a)] for a in order]
            leaf.append(order[full.index(min(full))])
        syms = [tuple(leaf)] + [tuple(p) for p in path[1:]]
        metric = 0
        for k in range(layers - 1, -1, -1):
            e = m._center(case.qr, case.rot.yh, syms, k)
            metric += m.increment(e, case.qr.R[k][k][0], *syms[k]) + s.symbol_cost(syms[k], k, tables, qm)
        first = det.res.trace[0]
        assert (first.level, first.rule, first.sym, first.ped) == (0, "leaf", syms[0], min(m.DMAX, metric)), i

        assert len(det.res.trace) == det.res.nodes - (layers - 1)


def test_lookahead_follows_a_certain_prior():
    rng = np.random.default_rng(14)
    for i in range(10):
        case = _draw(rng, 4, 6, 5)
        sent = m.to_levels(case.qr, case.bits, 6)
        la_level = [s.LA_MAX * (1 - 2 * b) for b in sent]
        costs = [m.apriori_cost(v, case.qr, case.rot, FRAC) for v in la_level]
        tables = m.cost_tables(costs, [m.preferred_bit(v) for v in la_level], 6, 4)
        for estimator in ("variance", "mean", "greedy"):
            path = s.lookahead_path(case.qr, case.rot, 6, la_level, FRAC, tables, estimator)
            assert [b for sym in path for b in m.symbol_bits(6, *sym)] == sent


def test_grant_cuts_the_unlimited_trace():
    # The node order depends only on the inputs and A, so a grant keeps a prefix of the turns
    rng = np.random.default_rng(17)
    for i in range(12):
        case = _draw(rng, 4, 6, 15)
        path = m.first_descent(case.qr, case.rot, 6, case.la_level, FRAC, case.costs, case.prefer)
        kwargs = dict(costs=case.costs, prefer=case.prefer, first_path=path, extrinsic=i % 2 == 0)
        full = m.search(case.qr, case.rot, 6, m.RADIUS_PER_LAYER_S1, 512, 48, **kwargs)
        for grant in (4, 5, 30, 48, 49, 100):
            if grant >= full.nodes:
                continue
            cut = m.search(case.qr, case.rot, 6, m.RADIUS_PER_LAYER_S1, grant, 48, **kwargs)
            assert cut.ending == "grant" and cut.nodes == grant
            assert cut.trace == full.trace[:grant - 3], (i, grant)
            assert cut.tail == (grant > 48)


# RADIUS AND LLRS


def test_clip_moves_with_the_prior():
    # Agreeing bits get D + RCLIP + a, disagreeing ones D + RCLIP - a, never below D
    lam = [m.DMAX] * 4
    ml = [0, 0, 1, 1]
    costs = [20, 20, 80, 20]
    prefer = [0, 1, 0, 1]
    out = m.clipped_lam(lam, 100, 50, m.RADIUS_FIXED, [m.DMAX] * 8, None, ml, costs, prefer)
    assert out == [170, 130, 100, 170]
    rho = [10] + [m.DMAX] * 7
    out = m.clipped_lam(lam, 100, 50, m.RADIUS_PER_LAYER_S1, rho, [0, 0, 0, 0], ml, costs, prefer)
    assert out == [130, 100, 100, 130]
    assert m.clipped_lam([5, 6], 0, 1, m.RADIUS_NONE, None, None, [0, 1], [9, 9], [0, 0]) == [5, 6]

    # Sums saturate at DMAX, and an unset sphere leaves the fixed bound
    out = m.clipped_lam([m.DMAX] * 2, m.DMAX - 10, 50, m.RADIUS_FIXED, None, None, [0, 0], [5, 5], [0, 1])
    assert out == [m.DMAX, m.DMAX]
    out = m.clipped_lam([m.DMAX] * 2, 1000, 50, m.RADIUS_ONE_SPHERE_S1, [m.DMAX] * 8, [0, 0], [0, 0], [5, 5], [0, 1])
    assert out == [1055, 1045]

    # A posteriori output takes the hard bounds
    assert m.clipped_lam(lam, 100, 50, m.RADIUS_FIXED, [m.DMAX] * 8, None) == [150] * 4


def _unit_rot(rclip, lsh=16):
    # One metric unit per LLR step
    return SimpleNamespace(rclip=rclip, invn=1 << lsh, lsh=lsh)


@pytest.mark.parametrize("clip,la,channel,want", [(127, 127, 40, 40), (64, 80, 30, 30), (64, 80, -30, -30),
                                                   (127, -100, 20, 20), (64, 80, 100, 64), (127, -100, 120, 120),
                                                   (64, -100, 120, 64)])
def test_extrinsic_is_not_taken_from_a_clipped_posterior(clip, la, channel, want):
    # One layer of QPSK, bit 0 carries the case; F equals the a priori fraction bits
    qr = SimpleNamespace(order=[0], layers=1, zdiag=[False])
    rot = _unit_rot(clip)
    posterior = channel + la
    ml = [0 if posterior >= 0 else 1, 0]
    costs = [abs(la), 0]
    prefer = [m.preferred_bit(la), 0]
    res = SimpleNamespace(d_ml=1000, ml_bits=ml, lam=[1000 + abs(posterior), m.DMAX], rho=[m.DMAX] * 8)
    for radius in (m.RADIUS_NONE, m.RADIUS_FIXED):
        out = m.soft_llrs(qr, rot, res, 2, clip, radius, [la, 0], FRAC, FRAC, costs, prefer)
        assert out[0] == want, (radius, out)
        assert out[1] == clip
        posterior_out = m.soft_llrs(qr, rot, res, 2, clip, radius, [la, 0], FRAC, FRAC, costs, prefer,
                                    extrinsic=False)
        assert posterior_out[0] == max(-clip, min(clip, posterior))


def test_posterior_magnitude_saturates():
    rot = _unit_rot(1, lsh=4)
    for delta in (1, 7, 8, 9, 100, 2047 * 16 - 9, 2047 * 16 - 8, 2047 * 16, 1 << 30):
        exact = _round_half_up(Fraction(delta * rot.invn, 1 << rot.lsh))
        assert m.posterior_magnitude(delta, rot) == max(1, min(2047, exact)), delta
    assert m.posterior_magnitude(0, rot) == 0

    # A nonzero delta that rounds to 0 gives one step, and a shift below 1 saturates
    small = SimpleNamespace(invn=1, lsh=10)
    assert m.posterior_magnitude(3, small) == 1
    for lsh in (0, -3):
        assert m.posterior_magnitude(1, SimpleNamespace(invn=1 << 17, lsh=lsh)) == 2047
        assert m.posterior_magnitude(0, SimpleNamespace(invn=1 << 17, lsh=lsh)) == 0


def test_apriori_alignment():
    for frac in range(4):
        for frac_a in range(4):
            for la in range(-127, 128):
                assert m.align_apriori(la, frac, frac_a) == _aligned(la, frac, frac_a)
                assert m.align_apriori(-la, frac, frac_a) == -m.align_apriori(la, frac, frac_a)
    assert m.align_apriori(-3, 0, 1) == -2 and m.align_apriori(-1, 0, 1) == -1 and m.align_apriori(1, 0, 1) == 1
    assert m.align_apriori(-5, 1, 3) == -1 and m.align_apriori(-6, 1, 3) == -2 and m.align_apriori(6, 1, 3) == 2


@pytest.mark.parametrize("frac,frac_a", [(3, 3), (3, 1), (1, 3), (0, 2), (2, 0)])
def test_extrinsic_is_posterior_minus_apriori_before_the_clip(frac, frac_a):
    rng = np.random.default_rng(30 + 4 * frac + frac_a)
    checked = clipped = 0
    for i in range(12):
        case = _draw(rng, 4, 6, 15, (0.5, 0.9)[i % 2], frac_a=frac_a)
        clip = (127, 40)[i % 2]
        radius = (m.RADIUS_NONE, m.RADIUS_FIXED, m.RADIUS_PER_LAYER_S1)[i % 3]
        cfg = _cfg(4, 6, radius, frac=frac, frac_a=frac_a, clip=clip)
        det = m.detect(case.H, case.y, case.nv, cfg, node_limit=64 + 16 * i, la=case.la)
        for value, posterior, la, bit in zip(det.llr, det.posterior, case.la, det.hard):
            aligned = _aligned(la, frac, frac_a)
            if posterior is None:
                assert value == (-clip if bit else clip)
                continue
            assert abs(posterior) <= 2047 and (posterior == 0 or (posterior < 0) == bool(bit))
            assert value == max(-clip, min(clip, posterior - aligned))
            checked += 1
            clipped += abs(posterior) >= clip and abs(posterior - aligned) < clip
    print(f"{checked} reached bits, {clipped} clipped only in L_D")
    assert checked > 150 and clipped > 0


def test_sign_rules_and_hard_bits():
    # A posteriori LLRs carry the sign of the hard decision, which is the ML point in both output modes
    rng = np.random.default_rng(15)
    disagree = 0
    for i in range(30):
        layers, qm = [(4, 6), (2, 8), (4, 4)][i % 3]
        case = _draw(rng, layers, qm, 20, 0.7)
        radius = i % 8
        avg = (None, 24, 64)[i % 3]
        grant = None if avg is None else 3 * avg
        post = m.detect(case.H, case.y, case.nv, _cfg(layers, qm, radius, post=True, avg=avg), grant, la=case.la)
        ext = m.detect(case.H, case.y, case.nv, _cfg(layers, qm, radius, avg=avg), grant, la=case.la)
        tables = m.cost_tables(case.costs, case.prefer, qm, layers)
        for det in (post, ext):
            level_bits = m.to_levels(det.qr, det.hard, qm)
            syms = [m.amp_of_bits(qm, level_bits[k * qm:(k + 1) * qm]) for k in range(layers)]
            assert s.path_metric(det.qr, det.rot, syms, tables, qm) == det.res.d_ml, i
        if avg is None:
            # Unlimited, so the hard point is the exhaustive a posteriori point, the same in both modes
            best = m.search(case.qr, case.rot, qm, m.RADIUS_NONE, costs=case.costs, prefer=case.prefer)
            assert post.res.d_ml == ext.res.d_ml == best.d_ml, i
        assert post.hard == ext.hard or post.res.nodes != ext.res.nodes or radius != m.RADIUS_NONE
        lam = m.from_levels(case.qr, post.res.lam, qm)
        for value, bit, reached in zip(post.llr, post.hard, lam):
            if value == 0:
                assert reached == post.res.d_ml
            else:
                assert (value < 0) == bool(bit)
        disagree += sum(v != 0 and (v < 0) != bool(b) for v, b in zip(ext.llr, ext.hard))
    # Extrinsic LLRs need not follow the hard bits, and with a strong prior some do not
    assert disagree > 0


def test_fixed_radius_gives_the_clipped_llr():
    # An unlimited search with the fixed radius, moved by the prior for the extrinsic output and not for the a
    # posteriori one, sends the exact LLR clipped
    rng = np.random.default_rng(18)
    total = off = 0
    for i in range(24):
        layers, qm = [(4, 4), (2, 6)][i % 2]
        case = _draw(rng, layers, qm, (10, 20)[i % 2], 0.8)
        clip = (127, 48, 20)[i % 3]
        post = i % 4 == 3
        exact = m.detect(case.H, case.y, case.nv, _cfg(layers, qm, m.RADIUS_NONE, post=post, clip=clip), la=case.la)
        fixed = m.detect(case.H, case.y, case.nv, _cfg(layers, qm, m.RADIUS_FIXED, post=post, clip=clip), la=case.la)
        assert fixed.res.ending == "done" and fixed.res.d_ml == exact.res.d_ml
        for got, want in zip(fixed.llr, exact.llr):
            assert abs(got - want) <= 1, (i, fixed.llr, exact.llr)
            off += got != want
            total += 1
        assert fixed.res.nodes <= exact.res.nodes
    assert off <= 0.01 * total


def test_zero_apriori_gives_the_hard_llrs():
    # An RE with ZAPR runs with zero bytes: unlimited, its LLRs in both output modes are those of the hard RE
    rng = np.random.default_rng(19)
    for i in range(24):
        layers, qm = [(4, 4), (2, 6), (3, 8), (1, 2)][i % 4]
        H, _, y, nv, _ = random_re(rng, layers, qm, (10, 20, 30)[i % 3])
        radius = (m.RADIUS_NONE, m.RADIUS_FIXED)[i % 2]
        hard_cfg = m.Config(layers, qm, i % 2, radius, FRAC, 127)
        hard = m.detect(H, y, nv, hard_cfg)
        level_bits = m.to_levels(hard.qr, hard.hard, qm)
        syms = [m.amp_of_bits(qm, level_bits[k * qm:(k + 1) * qm]) for k in range(layers)]
        assert m.point_distance(hard.qr, hard.rot, syms) == hard.res.d_ml, i
        for post in (False, True):
            cfg = _cfg(layers, qm, radius, order_mode=i % 2, post=post)
            soft = m.detect(H, y, nv, cfg, la=[0] * (layers * qm))
            assert soft.res.d_ml == hard.res.d_ml
            assert soft.llr == hard.llr, i
            assert all(b == h for b, h, v in zip(soft.hard, hard.hard, hard.llr) if v != 0)


def test_zero_apriori_re_runs_the_hard_search():
    # With every a priori LLR at zero the soft RE, first descent included, is the hard RE node for node
    rng = np.random.default_rng(23)
    for i in range(30):
        layers, qm = [(4, 4), (4, 6), (2, 8)][i % 3]
        H, _, y, nv, _ = random_re(rng, layers, qm, (10, 20, 30)[i % 3])
        radius = i % 8
        hard = m.detect(H, y, nv, m.Config(layers, qm, i % 2, radius, FRAC, 127, 64), 512)
        soft = m.detect(H, y, nv, _cfg(layers, qm, radius, order_mode=i % 2, avg=64), 512, la=[0] * (layers * qm))
        assert soft.res.trace == hard.res.trace, i
        assert (soft.llr, soft.hard) == (hard.llr, hard.hard), i


def test_zero_diagonal_layer_keeps_its_llrs():
    # A zero-diagonal layer of a soft RE follows the usual rules: exact when unlimited, and L_D - LA_F clipped
    rng = np.random.default_rng(21)
    nonzero = 0
    for i in range(8):
        H, _, y, nv, _ = random_re(rng, 4, 4, 20)
        for a in range(4):
            H[a][1] = (int(rng.integers(-2, 3)), int(rng.integers(-2, 3)))
        la = [int(v) for v in rng.integers(-127, 128, 16)]
        for post in (False, True):
            cfg = _cfg(4, 4, m.RADIUS_NONE, order_mode=i % 2, post=post)
            det = m.detect(H, y, nv, cfg, la=la)
            assert any(det.qr.zdiag) and det.res.ending == "done"
            la_level = m.to_levels(det.qr, la, 4)
            d_min, _, lam = _exhaustive(det.qr, det.rot, 4, [m.read_apriori(v) for v in la_level], FRAC,
                                        det.res.ml_bits)
            assert (det.res.d_ml, det.res.lam) == (d_min, lam)
            zero_layers = [det.qr.order[k] for k in range(4) if det.qr.zdiag[k]]
            for layer in zero_layers:
                for n in range(layer * 4, layer * 4 + 4):
                    posterior = det.posterior[n]
                    aligned = 0 if post else _aligned(m.read_apriori(la[n]), FRAC, FRAC)
                    want = (-127 if det.hard[n] else 127) if posterior is None else \
                        max(-127, min(127, posterior - aligned))
                    assert det.llr[n] == want
                    nonzero += det.llr[n] != 0

        # With zero a priori the layer's LLRs are those of the hard RE
        hard = m.detect(H, y, nv, m.Config(4, 4, i % 2, m.RADIUS_NONE, FRAC, 127))
        zapr = m.detect(H, y, nv, _cfg(4, 4, m.RADIUS_NONE, order_mode=i % 2), la=[0] * 16)
        assert zapr.llr == hard.llr
    assert nonzero > 0


def test_detect_checks_its_inputs():
    rng = np.random.default_rng(22)
    H, _, y, nv, _ = random_re(rng, 2, 4, 20)
    with pytest.raises(ValueError):
        m.detect(H, y, nv, m.Config(2, 4), la=[0] * 8)
    with pytest.raises(ValueError):
        m.detect(H, y, nv, _cfg(2, 4))
    with pytest.raises(ValueError):
        m.detect(H, y, nv, _cfg(2, 4), la=[0] * 7)

    # A dict configuration may leave out only the fields of the tail and of soft input
    with pytest.raises(KeyError):
        m.detect(H, y, nv, dict(layers=2, qm=4, order_mode=0, radius_mode=1, frac=2))
    plain = m.detect(H, y, nv, dict(layers=2, qm=4, order_mode=0, radius_mode=1, frac=2, clip=127))
    assert plain.llr == m.detect(H, y, nv, m.Config(2, 4, 0, 1, 2, 127)).llr
    soft = m.detect(H, y, nv, dict(layers=2, qm=4, order_mode=0, radius_mode=1, frac=2, clip=127, soft=True,
                                   apr_frac=2), la=[-128] * 8)
    assert soft.llr == m.detect(H, y, nv, _cfg(2, 4, 1, frac=2, frac_a=2), la=[-127] * 8).llr


# FLOATING-POINT MAX-LOG


@pytest.mark.parametrize("layers,qm", [(4, 4), (2, 6), (2, 8), (1, 2)])
def test_maxlog_without_prior_is_the_model_maxlog(layers, qm):
    rng = np.random.default_rng(10 + layers * qm)
    for _ in range(4):
        H, _, y, _, sigma2 = random_re(rng, layers, qm, 15)
        want = m.maxlog_float(H, y, sigma2, qm, layers)
        got = s.maxlog_apriori_float(H, y, sigma2, qm, layers, np.zeros(layers * qm))
        assert np.allclose(got, want, rtol=1e-12, atol=1e-9)


def test_maxlog_with_prior_by_direct_sum():
    rng = np.random.default_rng(11)
    layers, qm = 2, 4
    nbits = layers * qm
    for _ in range(5):
        H, _, y, _, sigma2 = random_re(rng, layers, qm, 12)
        la = rng.normal(0, 3, nbits)
        best = [[np.inf, np.inf] for _ in range(nbits)]
        for label in range(1 << nbits):
            bits = [(label >> (nbits - 1 - b)) & 1 for b in range(nbits)]
            value = m.float_metric(H, y, qm, layers, bits) / sigma2
            # -log P(bits) up to a constant: each bit pays L when it is 1
            value += sum(la[b] * bits[b] for b in range(nbits)) - sum(min(0.0, v) for v in la)
            for b in range(nbits):
                best[b][bits[b]] = min(best[b][bits[b]], value)
        want = [one - zero for zero, one in best]
        got = s.maxlog_apriori_float(H, y, sigma2, qm, layers, la)
        assert np.allclose(got, want, atol=1e-9)

