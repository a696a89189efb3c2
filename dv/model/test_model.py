import itertools
import os
import sys
from math import isqrt
from types import SimpleNamespace

import numpy as np
import pytest
from py3gpp import nrSymbolModulate

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hsd_model as m  # noqa: E402
import hsd_schedule as sched  # noqa: E402
from hsd_channel import random_channel, random_re  # noqa: E402

MODULATIONS = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
SNRS = (10, 20, 30)
EXACT_CASES = [(4, 4), (2, 6), (2, 8)]


def _cfg(layers, qm, order_mode=m.ORDER_NATURAL, radius_mode=m.RADIUS_NONE, frac=2, clip=127):
    return m.Config(layers, qm, order_mode, radius_mode, frac, clip)


def _hard(llr):
    return [1 if v < 0 else 0 for v in llr]


# CONSTELLATION


@pytest.mark.parametrize("qm", sorted(MODULATIONS))
def test_gray_mapping_matches_nr(qm):
    labels = list(itertools.product((0, 1), repeat=qm))
    stream = np.array([b for label in labels for b in label])
    points = np.asarray(nrSymbolModulate(stream, MODULATIONS[qm])) * np.sqrt(m.NORM[qm])
    assert len(points) == len(labels)
    for label, point in zip(labels, points):
        t, u = m.amp_of_bits(qm, list(label))
        assert abs(point - complex(t, u)) < 1e-9, (label, point)
        assert m.symbol_bits(qm, t, u) == list(label)


def test_gray_table_of_note():
    assert [m.amp_of_bits(4, [b0, 0, b2, 0])[0] for b0, b2 in ((0, 0), (0, 1), (1, 0), (1, 1))] == [1, 3, -1, -3]
    assert m.amp_of_bits(6, [1, 0, 1, 0, 1, 0]) == (-7, 3)
    assert m.amp_of_bits(8, [0, 1, 1, 0, 0, 1, 1, 0]) == (9, -3)


# SLICE, ZIGZAG AND ENUMERATION


def test_slice_and_zigzag():
    rng = np.random.default_rng(3)
    for qm in (2, 4, 6, 8):
        side = 1 << (qm // 2)
        amps = m.amplitudes(qm)
        for _ in range(300):
            r = int(rng.integers(0, 1 << 18))
            x = int(rng.integers(-(side + 2) * r - 5, (side + 2) * r + 6))
            seq = m.zigzag(x, r, side)
            assert sorted(seq) == amps
            dists = [m.dist1(x, r, t) for t in seq]
            assert dists == sorted(dists)
            if r:
                best = min(amps, key=lambda t: (abs(x - r * t), t))
                assert seq[0] == best
    # A numerator on a threshold slices to the lower amplitude
    assert m.slice_amp(2 * 1000, 1000, 4) == 1
    assert m.slice_amp(2 * 1000 + 1, 1000, 4) == 3
    assert m.slice_amp(0, 0, 16) == -15
    assert m.slice_amp(1, 0, 16) == 15


def test_slice_counts_thresholds():
    rng = np.random.default_rng(8)
    for qm in (2, 4, 6, 8):
        side = 1 << (qm // 2)
        for _ in range(2000):
            r = int(rng.integers(1, 1 << 18))
            x = int(rng.integers(-(side + 2) * r, (side + 2) * r + 1))
            if rng.random() < 0.3:
                x = r * int(rng.integers(-side, side + 1))
            count = sum(1 for threshold in range(-(side - 2), side - 1, 2) if x > r * threshold)
            assert m.slice_amp(x, r, side) == -(side - 1) + 2 * count


def _level(e, r, qm, above=0):
    amps = m.amplitudes(qm)
    level = m._Level(e, r, amps, [m.AMP_INDEX[qm][a] for a in amps], above)
    level.base = m.DMAX
    return level


def test_level_order_is_zigzag():
    rng = np.random.default_rng(9)
    for qm in (2, 4, 6, 8):
        side = 1 << (qm // 2)
        for trial in range(300):
            r = int(rng.integers(0, 1 << 18)) if trial % 10 else 0
            e = tuple(int(rng.integers(-(side + 2) * max(r, 1), (side + 2) * max(r, 1) + 1)) for _ in range(2))
            if trial % 3 == 0 and r:
                # Centers on a threshold or on an amplitude
                e = (r * int(rng.integers(-side, side + 1)), r * int(rng.integers(-side, side + 1)))
            level = _level(e, r, qm)
            assert level.zi == m.zigzag(e[0], r, side)
            assert level.zq == m.zigzag(e[1], r, side)


def test_level_without_pruning_is_increment_order():
    # With every threshold at DMAX a column or row is cleared only once used up, and the selections give
    # every other child once, in increment order with ties to the smaller column and then row
    rng = np.random.default_rng(4)
    open_table = [m.DMAX] * 16
    for qm in (2, 4, 6, 8):
        side = 1 << (qm // 2)
        for _ in range(50):
            r = int(rng.integers(1, 1 << 18))
            e = (int(rng.integers(-side * r, side * r)), int(rng.integers(-side * r, side * r)))
            level = _level(e, r, qm)
            children = [((0, 0), level.slice()[1])]
            cleared = [0, 0]
            while True:
                cleared_cols, cleared_rows, skipped = level.select(open_table, open_table)
                cleared[0] += cleared_cols
                cleared[1] += cleared_rows
                if level.ready is None:
                    break
                assert skipped == 0
                i, j, ped = level.ready
                children.append(((i, j), ped))
            assert cleared == [side, side]
            keys = [(m.increment(e, r, level.zi[i], level.zq[j]), i, j) for (i, j), _ in children]
            assert len(children) == side * side
            assert keys == sorted(keys)
            assert all(ped == key[0] for (_, ped), key in zip(children, keys))


# QR


@pytest.mark.parametrize("order_mode", [m.ORDER_NATURAL, m.ORDER_SORTED])
@pytest.mark.parametrize("layers", [1, 2, 3, 4])
def test_qr_reproduces_channel(layers, order_mode):
    rng = np.random.default_rng(10 + layers)
    for trial in range(30):
        scale = float(2.0 ** rng.uniform(4, 13))
        H = random_channel(rng, layers, 4, scale)
        qr = m.qr_group(H, layers, order_mode)
        assert sorted(qr.order) == list(range(layers))
        if any(qr.zdiag):
            continue
        hn = np.array([[complex(*H[a][l]) for l in qr.order] for a in range(4)]) * 2.0 ** qr.sh
        r = np.array([[complex(*v) for v in row] for row in qr.R])
        w = np.array([[complex(*v) for v in row] for row in qr.W]) / 2.0 ** m.W_FRAC
        q = w.conj().T
        top = np.abs(hn).max()
        cond = np.linalg.cond(hn)
        assert np.abs(q @ r - hn).max() < 1e-3 * top
        assert np.abs(w @ hn - r).max() < 1e-3 * top
        # Rounded rows of R leave W W^H - I of order cond^2 2^-17
        assert np.abs(w @ w.conj().T - np.eye(layers)).max() < cond * cond * 2.0 ** -14
        assert np.allclose(np.tril(r, -1), 0)
        assert all(qr.R[k][k][1] == 0 and qr.R[k][k][0] > 0 for k in range(layers))
        if order_mode == m.ORDER_SORTED:
            # Each level took the remaining layer with the smallest Schur diagonal
            h = np.array([[complex(*H[a][l]) for l in range(layers)] for a in range(4)]) * 2.0 ** qr.sh
            for k in range(layers):
                chosen = qr.order[:k]
                schur = {}
                for c in range(layers):
                    if c in chosen:
                        continue
                    basis = h[:, chosen]
                    proj = basis @ np.linalg.lstsq(basis, h[:, c], rcond=None)[0] if chosen else 0
                    schur[c] = np.linalg.norm(h[:, c] - proj) ** 2
                assert schur[qr.order[k]] <= min(schur.values()) * (1 + 1e-4) + 64


def test_qr_zero_diagonal():
    rng = np.random.default_rng(5)
    for trial in range(20):
        H = random_channel(rng, 4, 4, 1500.0)
        for a in range(4):
            H[a][2] = (0, 0)
        qr = m.qr_group(H, 4, m.ORDER_NATURAL)
        assert qr.zdiag == [False, False, True, False]
        assert qr.D[2] == 0
        assert qr.R[2] == [(0, 0)] * 4
        assert qr.W[2] == [(0, 0)] * 4
        assert all(qr.R[k][2] == (0, 0) for k in range(2))
        sorted_qr = m.qr_group(H, 4, m.ORDER_SORTED)
        assert sorted_qr.order[0] == 2 and sorted_qr.zdiag == [True, False, False, False]
        assert all(flag == (d < 1 << 20) for flag, d in zip(sorted_qr.zdiag, sorted_qr.D))


def test_duplicate_column_is_flagged():
    rng = np.random.default_rng(6)
    trials = 40
    flagged = {m.ORDER_NATURAL: 0, m.ORDER_SORTED: 0}
    for trial in range(trials):
        H = random_channel(rng, 4, 4, float(2.0 ** rng.uniform(5, 13.3)))
        source, target = (int(v) for v in rng.choice(4, 2, replace=False))
        for a in range(4):
            H[a][target] = H[a][source]
        for order_mode in flagged:
            qr = m.qr_group(H, 4, order_mode)
            assert sum(qr.zdiag) <= 1, (trial, order_mode, qr.D)
            if sum(qr.zdiag) == 1:
                layer = qr.order[qr.zdiag.index(True)]
                assert layer in (source, target)
                if order_mode == m.ORDER_NATURAL:
                    assert layer == max(source, target)
                flagged[order_mode] += 1

    # Rounding of the rows above leaves a duplicate column a residual below 2^18, under the threshold
    assert flagged == {m.ORDER_NATURAL: trials, m.ORDER_SORTED: trials}, flagged


def test_zero_diagonal_threshold():
    rng = np.random.default_rng(7)
    below = above = 0
    for trial in range(60):
        H = random_channel(rng, 2, 4, 2000.0)
        step = int(rng.integers(1, 16))
        for a in range(4):
            H[a][1] = (H[a][0][0] + int(rng.integers(-step, step + 1)), H[a][0][1] + int(rng.integers(-step, step + 1)))
        qr = m.qr_group(H, 2, m.ORDER_NATURAL)
        assert qr.zdiag[0] is False
        assert qr.zdiag[1] == (qr.D[1] < 1 << 20), qr.D
        if qr.zdiag[1]:
            assert qr.R[1] == [(0, 0)] * 2 and qr.W[1] == [(0, 0)] * 4
            below += 1
        else:
            assert qr.R[1][1][0] == isqrt(qr.D[1])
            above += 1
    assert below >= 5 and above >= 5, (below, above)


def test_qr_normalization():
    H = [[(0, 0)] * 4 for _ in range(4)]
    H[0][0] = (1, 0)
    assert m.qr_group(H, 1, 0).sh == 15
    H[0][0] = (-32768, 0)
    assert m.qr_group(H, 1, 0).sh == 0
    H[0][0] = (0, 300)
    qr = m.qr_group(H, 1, 0)
    assert qr.sh == 7 and (300 << 7) >= 1 << 15 and (300 << 6) < 1 << 15
    zero = [[(0, 0)] * 4 for _ in range(4)]
    qr = m.qr_group(zero, 2, 0)
    assert qr.sh == 0 and qr.zdiag == [True, True]


# SEARCH AGAINST EXHAUSTIVE MAX-LOG


def _exact_runs(layers, qm, snr, count, seed):
    rng = np.random.default_rng(seed)
    for i in range(count):
        frac = i % 4
        scale = float(2.0 ** rng.uniform(5, 13.3))
        H, _, y, nv, sigma2 = random_re(rng, layers, qm, snr, scale)
        det = m.detect(H, y, nv, _cfg(layers, qm, i % 2, m.RADIUS_NONE, frac, 127))
        yield H, y, sigma2, frac, det


@pytest.mark.parametrize("snr", SNRS)
@pytest.mark.parametrize("layers,qm", EXACT_CASES)
def test_search_matches_ml_and_maxlog(layers, qm, snr):
    count = 30 if qm < 8 else 40
    total = within = ties = 0
    for H, y, sigma2, frac, det in _exact_runs(layers, qm, snr, count, 1000 * layers + 10 * qm + snr):
        assert det.res.ending == "done"
        ml = m.ml_exhaustive(H, y, qm, layers)
        found = m.output_bits(det.qr, det.res.ml_bits, qm)
        assert _hard(det.llr) == found
        level_syms = [m.amp_of_bits(qm, det.res.ml_bits[k * qm:(k + 1) * qm]) for k in range(layers)]
        assert det.res.d_ml == m.point_distance(det.qr, det.rot, level_syms)
        assert min(det.res.lam) >= det.res.d_ml
        # Small integer channels can tie exactly, and then any of the tied points is an ML point
        if found != ml:
            assert m.float_metric(H, y, qm, layers, found) == m.float_metric(H, y, qm, layers, ml)
            ties += 1
        ref = np.clip(np.round(m.maxlog_float(H, y, sigma2, qm, layers) * 2.0 ** frac), -127, 127)
        diff = np.abs(np.array(det.llr) - ref)
        total += diff.size
        within += int((diff <= 1).sum())
    assert within >= 0.99 * total, f"{within} of {total} LLRs within one LSB"
    assert ties <= count // 10


def _near_tie_gap(H, y, qm, layers, det, found, ml):
    # A swapped ML point is accepted only when the search holds it as the better point by its own metric
    # and the float gap is within the resolution of that metric. Each point carries 2L floors of one unit
    # (2^(16 - 2 sh) squared input LSBs), and the 17-bit rounding of R and W adds a relative error that
    # grows as cond(H)^2 and stays below 2^-11 cond^2 on random channels, so 2^-10 cond^2 is allowed.
    def level_symbols(bits):
        return [m.amp_of_bits(qm, bits[layer * qm:(layer + 1) * qm]) for layer in det.qr.order]

    distance_found = m.point_distance(det.qr, det.rot, level_symbols(found))
    assert distance_found <= m.point_distance(det.qr, det.rot, level_symbols(ml))
    metric_found = m.float_metric(H, y, qm, layers, found)
    metric_ml = m.float_metric(H, y, qm, layers, ml)
    h = np.array([[complex(*H[a][layer]) for layer in range(layers)] for a in range(4)])
    unit = 2.0 ** (16 - 2 * det.qr.sh)
    bound = 4 * layers * unit + 2.0 ** -10 * np.linalg.cond(h) ** 2 * (metric_found + metric_ml)
    gap = metric_found - metric_ml
    assert 0 <= gap <= bound, (gap, bound)
    return gap


def test_near_tie_within_metric_resolution():
    # The two best points are 1,184 squared LSBs apart (6e-5 sigma^2), close enough for the rounding of R
    # and yh to reverse them in one of the orders
    H = [[(-1051, 1003), (143, -149), (1128, 306), (-424, -196)],
         [(1156, -103), (-1083, -67), (-1962, -620), (856, -916)],
         [(-532, 187), (-1797, 264), (-7, -1777), (798, -2475)],
         [(945, -1979), (338, 33), (-3001, 802), (-887, 559)]]
    y = [(3724, 3671), (-282, -2327), (7721, 194), (-9993, -10025)]
    nv = 55697
    ml = m.ml_exhaustive(H, y, 4, 4)
    near_ties = {}
    for order_mode in (m.ORDER_NATURAL, m.ORDER_SORTED):
        det = m.detect(H, y, nv, _cfg(4, 4, order_mode))
        assert det.res.ending == "done"
        found = m.output_bits(det.qr, det.res.ml_bits, 4)
        if found != ml:
            near_ties[order_mode] = _near_tie_gap(H, y, 4, 4, det, found, ml) / m.nv_sigma2(nv)
    print(f"near-ties in sigma^2 by order: {near_ties}")
    assert near_ties, "every order found the exhaustive ML point"
    assert all(gap < 1e-4 for gap in near_ties.values()), f"a miss wider than the metric resolution: {near_ties}"


# INTEGER METRIC BY EXHAUSTIVE ENUMERATION


def _dimension_bits(qm):
    # Bit i of each amplitude of amplitudes(qm), the same table in both dimensions
    return np.array([[m.symbol_bits(qm, a, a)[2 * i] for i in range(qm // 2)] for a in m.amplitudes(qm)],
                    dtype=np.int8)


def _distance_table(x, r, amps):
    d = x[:, None] - r * amps[None, :]
    return np.minimum(m.DMAX, (d * d) >> 16)


def _center_arrays(qr, rot, sym_t, sym_u, k):
    e_re = np.full(len(sym_t), rot.yh[k][0], dtype=np.int64)
    e_im = np.full(len(sym_t), rot.yh[k][1], dtype=np.int64)
    for j in range(k + 1, qr.layers):
        r_re, r_im = qr.R[k][j]
        e_re -= r_re * sym_t[:, j] - r_im * sym_u[:, j]
        e_im -= r_re * sym_u[:, j] + r_im * sym_t[:, j]
    return e_re, e_im


def _brute_force(qr, rot, qm, ml_bits):
    # Every lattice point above level 0, with the level-0 symbol reduced per bit value. Returns the smallest
    # metric, every point that reaches it, and per bit the smallest metric of a point whose bit differs
    # from ml_bits.
    size = qr.layers
    amps = np.array(m.amplitudes(qm), dtype=np.int64)
    side = len(amps)
    dbits = _dimension_bits(qm)
    ped = np.zeros(1, dtype=np.int64)
    sym_t = np.zeros((1, size), dtype=np.int64)
    sym_u = np.zeros((1, size), dtype=np.int64)
    for k in range(size - 1, 0, -1):
        e_re, e_im = _center_arrays(qr, rot, sym_t, sym_u, k)
        r = qr.R[k][k][0]
        a = _distance_table(e_re, r, amps)
        b = _distance_table(e_im, r, amps)
        di = np.minimum(m.DMAX, a[:, :, None] + b[:, None, :]).reshape(len(ped), -1)
        ped = np.minimum(m.DMAX, ped[:, None] + di).reshape(-1)
        sym_t = np.repeat(sym_t, side * side, axis=0)
        sym_u = np.repeat(sym_u, side * side, axis=0)
        sym_t[:, k] = np.tile(np.repeat(amps, side), len(ped) // (side * side))
        sym_u[:, k] = np.tile(np.tile(amps, side), len(ped) // (side * side))
    e_re, e_im = _center_arrays(qr, rot, sym_t, sym_u, 0)
    a = _distance_table(e_re, qr.R[0][0][0], amps)
    b = _distance_table(e_im, qr.R[0][0][0], amps)
    a_min = a.min(axis=1)
    b_min = b.min(axis=1)
    best = np.minimum(m.DMAX, ped + np.minimum(m.DMAX, a_min + b_min))
    d_min = int(best.min())

    # Counter minima of the path bits, then of the level-0 bits
    lam = [m.DMAX] * (size * qm)
    for k in range(1, size):
        for q in range(qm):
            values = sym_t[:, k] if q % 2 == 0 else sym_u[:, k]
            bit = dbits[np.searchsorted(amps, values), q // 2]
            mask = bit != ml_bits[k * qm + q]
            if mask.any():
                lam[k * qm + q] = int(best[mask].min())
    for q in range(qm):
        flipped = dbits[:, q // 2] != ml_bits[q]
        if q % 2 == 0:
            di = np.minimum(m.DMAX, a[:, flipped].min(axis=1) + b_min)
        else:
            di = np.minimum(m.DMAX, a_min + b[:, flipped].min(axis=1))
        lam[q] = int(np.minimum(m.DMAX, ped + di).min())

    points = []
    for p in np.flatnonzero(best == d_min):
        for t in amps[a[p] == a_min[p]]:
            for u in amps[b[p] == b_min[p]]:
                syms = [(int(t), int(u))] + [(int(sym_t[p, k]), int(sym_u[p, k])) for k in range(1, size)]
                points.append([bit for sym in syms for bit in m.symbol_bits(qm, *sym)])
    return d_min, points, lam


EXACT_INTEGER_CASES = [(2, 2, 40), (2, 4, 40), (2, 6, 30), (2, 8, 15), (4, 2, 40), (4, 4, 20), (4, 6, 3)]


@pytest.mark.parametrize("layers,qm,count", EXACT_INTEGER_CASES)
def test_search_equals_exhaustive_integer_metric(layers, qm, count):
    rng = np.random.default_rng(4000 + 10 * layers + qm)
    ties = 0
    for i in range(count):
        snr = (10, 20, 30)[i % 3] if (layers, qm) != (4, 6) else 25
        H, _, y, nv, _ = random_re(rng, layers, qm, snr, float(2.0 ** rng.uniform(5, 13.3)))
        if i % 5 == 4:
            # A layer that reaches no antenna: all its symbols tie
            dead = int(rng.integers(0, layers))
            for a in range(4):
                H[a][dead] = (0, 0)
        qr = m.qr_group(H, layers, i % 2)
        rot = m.rotate(qr, y, nv, qm, i % 4, 127)
        res = m.search(qr, rot, qm, m.RADIUS_NONE)
        assert res.ending == "done"
        d_min, points, lam = _brute_force(qr, rot, qm, res.ml_bits)
        assert res.d_ml == d_min, i
        assert res.ml_bits in points, i
        assert res.lam == lam, i
        ties += len(points) > 1
    print(f"{ties} of {count} REs with tied ML points")
    assert ties >= count // 5


# TURN RULES AGAINST THE THRESHOLDS


def _spheres(radius_mode, layers, qm):
    nbits = layers * qm
    if radius_mode in (2, 3):
        return [0] * nbits
    if radius_mode in (4, 5):
        return [b // qm for b in range(nbits)]
    if radius_mode in (6, 7):
        return [2 * (b // qm) + (b % qm) % 2 for b in range(nbits)]
    return None


def _clipped(state, rot, radius_mode, layers, qm):
    spheres = _spheres(radius_mode, layers, qm)
    out = []
    for b, value in enumerate(state.lam):
        if radius_mode >= 1:
            value = min(value, state.d_ml + rot.rclip)
        if spheres is not None:
            value = min(value, state.d_ml + state.rho[spheres[b]])
        out.append(min(value, m.DMAX))
    return out


def _center(qr, rot, path, k):
    e_re, e_im = rot.yh[k]
    for j in range(k + 1, qr.layers):
        (r_re, r_im), (t, u) = qr.R[k][j], path[j]
        e_re -= r_re * t - r_im * u
        e_im -= r_re * u + r_im * t
    return e_re, e_im


def _increment(e, r, t, u):
    a = min(m.DMAX, ((e[0] - r * t) ** 2) >> 16)
    b = min(m.DMAX, ((e[1] - r * u) ** 2) >> 16)
    return min(m.DMAX, a + b)


def _states(qr, rot, qm, radius_mode, avg=None):
    # The result after every turn: states[t] after t turns, states[0] the loaded state
    size = qr.layers
    full = m.search(qr, rot, qm, radius_mode, None, avg)
    nbits = size * qm
    start = SimpleNamespace(d_ml=m.DMAX, ml_bits=[0] * nbits, lam=[m.DMAX] * nbits, rho=[m.DMAX] * 8,
                            armed=[False] * 8)
    states = [start] + [m.search(qr, rot, qm, radius_mode, grant, avg) for grant in range(size, full.nodes)]
    states.append(full)
    assert len(states) == len(full.trace) + 1
    return full, states


def _relevant_max(lamp, ml, path, sym, k, qm):
    # Largest lam' over the bits that a node at level k can update
    size = len(path)
    best = max(lamp[:k * qm], default=0)
    bits = m.symbol_bits(qm, *sym)
    for q in range(qm):
        if k == 0 or bits[q] != ml[k * qm + q]:
            best = max(best, lamp[k * qm + q])
    for j in range(k + 1, size):
        bits = m.symbol_bits(qm, *path[j])
        for q in range(qm):
            if bits[q] != ml[j * qm + q]:
                best = max(best, lamp[j * qm + q])
    return best


def _check_turns(qr, rot, qm, radius_mode, full, states, avg=None):
    # Replays the trace: partial distances, the pass test of every pending node, the candidate of every
    # selection against the thresholds at its turn, and single visits per level start. In the tail every
    # threshold of levels 1 and up is D, and the leaves keep their usual test.
    size = qr.layers
    trace = full.trace
    path = list(rot.babai)
    peds = list(rot.ped) + [0]
    visited = {k: {rot.babai[k]} for k in range(1, size)}
    counts = {"skip": 0, "checked": 0, "passed over": 0}
    for t, turn in enumerate(trace):
        state = states[t]
        lamp = _clipped(state, rot, radius_mode, size, qm)
        assert all(value >= state.d_ml for value in lamp)
        leaf_lamp = lamp
        if avg is not None and size - 1 + t >= avg:
            lamp = [state.d_ml] * len(lamp)
        k = turn.level

        # Candidates of the selections made on this state: the first descent's, then this turn's
        selecting = list(range(1, size)) if t == 0 else []
        if k > 0 and turn.sym is not None:
            selecting.append(k)
        for level in selecting:
            later = next((other for other in trace[t + 1:] if other.level >= level), None)
            if later is None or later.level != level or later.sym is None:
                continue
            e = _center(qr, rot, path, level)
            assert later.ped == min(m.DMAX, peds[level + 1] + _increment(e, qr.R[level][level][0], *later.sym))
            assert later.ped < _relevant_max(lamp, state.ml_bits, path, later.sym, level, qm)
            counts["checked"] += 1

        # The pending node of this turn
        if turn.sym is None:
            assert turn.rule == "up" and k > 0
            assert (turn.cleared_cols, turn.cleared_rows, turn.skipped) == (0, 0, 0)
            continue
        e = _center(qr, rot, path, k)
        assert turn.ped == min(m.DMAX, peds[k + 1] + _increment(e, qr.R[k][k][0], *turn.sym))
        if k > 0:
            assert turn.sym not in visited[k], (t, turn)
            visited[k].add(turn.sym)

        # Symbols passed over in the chosen column, the chosen row less c_i before the selection
        if k == 0:
            assert (turn.cleared_cols, turn.cleared_rows, turn.skipped) == (0, 0, 0)
        else:
            later = next((other for other in trace[t + 1:] if other.level >= k), None)
            if later is not None:
                skipped = 0
                if later.level == k and later.sym is not None:
                    rows = m.zigzag(e[1], qr.R[k][k][0], 1 << (qm // 2))
                    column = [rows.index(u) + 1 for t_taken, u in visited[k] if t_taken == later.sym[0]]
                    skipped = rows.index(later.sym[1]) - max(column, default=0)
                assert turn.skipped == skipped, (t, turn)
                counts["passed over"] += skipped
        passes = t == 0 or turn.ped < _relevant_max(leaf_lamp if k == 0 else lamp, state.ml_bits, path, turn.sym, k, qm)
        assert (turn.rule in ("descend", "leaf")) == passes, (t, turn)
        assert turn.rule in (("leaf", "up") if k == 0 else ("descend", "skip"))
        if turn.rule == "skip":
            counts["skip"] += 1
            following = trace[t + 1] if t + 1 < len(trace) else None
            assert following is None or following.level > k or following.rule == "descend"
        if turn.rule == "descend":
            path[k] = turn.sym
            peds[k] = turn.ped
            if k > 1:
                visited[k - 1] = set()
    assert full.nodes == size - 1 + len(trace)
    return counts


TURN_CASES = [(2, 2, 5), (2, 4, 10), (3, 4, 15), (4, 2, 5), (4, 4, 20), (2, 6, 20), (1, 4, 10)]


@pytest.mark.parametrize("radius_mode", list(m.RADIUS_CODES))
def test_turns_follow_the_thresholds(radius_mode):
    rng = np.random.default_rng(60 + radius_mode)
    totals = {"skip": 0, "checked": 0, "passed over": 0, "REs": 0}
    for layers, qm, snr in TURN_CASES:
        for i in range(6):
            H, _, y, nv, _ = random_re(rng, layers, qm, snr)
            qr = m.qr_group(H, layers, i % 2)
            rot = m.rotate(qr, y, nv, qm, 3, 20 + 20 * i)
            if m.search(qr, rot, qm, radius_mode).nodes > 400:
                continue
            full, states = _states(qr, rot, qm, radius_mode)
            counts = _check_turns(qr, rot, qm, radius_mode, full, states)
            for key in counts:
                totals[key] += counts[key]
            totals["REs"] += 1
    print(totals)
    assert totals["REs"] >= 30 and totals["skip"] > 0 and totals["checked"] > 100


# COLUMN AND ROW SKIPPING


def _activations(qr, rot, trace):
    # Turns of each level from its start to its end, with the path above it
    size = qr.layers
    path = list(rot.babai)
    current = {k: dict(level=k, path=list(path), visits=[rot.babai[k]], turns=[]) for k in range(1, size)}
    done = []
    for turn in trace:
        k = turn.level
        if k == 0:
            continue
        current[k]["turns"].append(turn)
        if turn.sym is not None:
            current[k]["visits"].append(turn.sym)
        if turn.rule == "descend":
            path[k] = turn.sym
            if k > 1:
                done.append(current[k - 1])
                current[k - 1] = dict(level=k - 1, path=list(path), visits=[], turns=[])
    return done + list(current.values())


def _bypassed(qr, rot, qm, activation):
    # Columns and rows of which no symbol was visited although every one of their symbols has a smaller
    # increment than the last symbol visited
    k = activation["level"]
    r = qr.R[k][k][0]
    e = _center(qr, rot, activation["path"], k)
    amps = m.amplitudes(qm)
    last = max(_increment(e, r, *sym) for sym in activation["visits"])
    seen_t = {t for t, _ in activation["visits"]}
    seen_u = {u for _, u in activation["visits"]}
    columns = [t for t in amps if t not in seen_t and all(_increment(e, r, t, u) < last for u in amps)]
    rows = [u for u in amps if u not in seen_u and all(_increment(e, r, t, u) < last for t in amps)]
    return columns, rows


def _skip_case(seed, layers, qm, snr, radius_mode):
    rng = np.random.default_rng(seed)
    H, _, y, nv, _ = random_re(rng, layers, qm, snr)
    qr = m.qr_group(H, layers, m.ORDER_NATURAL)
    rot = m.rotate(qr, y, nv, qm, 3, 127)
    return qr, rot, m.search(qr, rot, qm, radius_mode)


def _check_bypass(qr, rot, qm, res, want):
    found = []
    for activation in _activations(qr, rot, res.trace):
        visits = activation["visits"]
        assert len(set(visits)) == len(visits)
        columns, rows = _bypassed(qr, rot, qm, activation)
        cleared_cols = sum(turn.cleared_cols for turn in activation["turns"])
        skipped = sum(turn.skipped for turn in activation["turns"])
        if want == "column" and columns and cleared_cols:
            found.append((activation, len(columns) * len(m.amplitudes(qm))))
        if want == "row" and rows and skipped:
            found.append((activation, len(rows) * len(m.amplitudes(qm))))
    return found


# Seeds found by a search over seeds 0 to 199 of random 4-layer channels, natural order, F = 3, CLIP = 127
SKIP_COLUMN_CASE = dict(seed=143, layers=4, qm=4, snr=10, radius_mode=m.RADIUS_NONE)
SKIP_ROW_CASE = dict(seed=77, layers=4, qm=4, snr=20, radius_mode=m.RADIUS_NONE)


@pytest.mark.parametrize("case,want", [(SKIP_COLUMN_CASE, "column"), (SKIP_ROW_CASE, "row")])
def test_whole_column_or_row_skipped(case, want):
    qr, rot, res = _skip_case(**case)
    assert res.ending == "done"
    found = _check_bypass(qr, rot, case["qm"], res, want)
    assert found, want
    for activation, bypassed in found:
        turns = sum(1 for turn in activation["turns"] if turn.sym is not None)
        print(f"level {activation['level']}: {bypassed} symbols bypassed, {turns} turns with a symbol")

    # One node per turn, so the bypassed symbols cost none
    assert res.nodes == case["layers"] - 1 + len(res.trace)


# RADIUS


def _check_radius(radius_mode, full, states, layers, qm):
    spheres = _spheres(radius_mode, layers, qm)
    used = set(spheres)
    scheme = 1 if radius_mode % 2 == 0 else 2
    events = {"new ML": 0, "counter": 0, "tie": 0}
    for t, turn in enumerate(full.trace, start=1):
        before, after = states[t - 1], states[t]
        assert all(1 <= value <= m.DMAX for value in after.rho)
        if t == 1:
            assert after.rho == [m.DMAX] * 8
            assert after.armed == [s in used for s in range(8)]
            continue
        if turn.rule != "leaf":
            assert (after.rho, after.armed) == (before.rho, before.armed)
            continue
        if after.d_ml < before.d_ml:
            events["new ML"] += 1
            changed = {spheres[b] for b in range(layers * qm) if after.ml_bits[b] != before.ml_bits[b]}
            for s in range(8):
                if s in changed:
                    assert (after.rho[s], after.armed[s]) == (before.d_ml - after.d_ml, False)
                elif s in used and scheme == 2:
                    assert (after.rho[s], after.armed[s]) == (before.rho[s], True)
                else:
                    assert (after.rho[s], after.armed[s]) == (before.rho[s], before.armed[s])
            continue
        for s in range(8):
            down = [after.lam[b] for b in range(layers * qm) if spheres[b] == s and after.lam[b] < before.lam[b]]
            assert all(value >= after.d_ml for value in down)
            if before.armed[s] and down and min(down) > after.d_ml:
                events["counter"] += 1
                assert (after.rho[s], after.armed[s]) == (min(down) - after.d_ml, False)
            else:
                events["tie"] += bool(before.armed[s] and down)
                assert (after.rho[s], after.armed[s]) == (before.rho[s], before.armed[s])
    return events


@pytest.mark.parametrize("radius_mode", list(range(2, 8)))
def test_adaptive_radius_schedule(radius_mode):
    rng = np.random.default_rng(80 + radius_mode)
    totals = {"new ML": 0, "counter": 0}
    for layers, qm, snr in [(2, 4, 10), (4, 2, 5), (4, 4, 15), (3, 4, 10), (2, 6, 20)]:
        for i in range(4):
            H, _, y, nv, _ = random_re(rng, layers, qm, snr)
            qr = m.qr_group(H, layers, i % 2)
            rot = m.rotate(qr, y, nv, qm, 3, 127)
            if m.search(qr, rot, qm, radius_mode).nodes > 400:
                continue
            full, states = _states(qr, rot, qm, radius_mode)
            for state in states[1:]:
                assert all(value >= state.d_ml for value in _clipped(state, rot, radius_mode, layers, qm))
            events = _check_radius(radius_mode, full, states, layers, qm)
            for key in totals:
                totals[key] += events[key]
    print(totals)
    assert totals["new ML"] > 0 and totals["counter"] > 0


def _tie_channel(rng, shape, layers, qm, snr):
    # A top layer that reaches no antenna ties on all its bits, a zero received vector ties every point
    # with its negative
    H, _, y, nv, _ = random_re(rng, layers, qm, snr)
    if shape == "zero column":
        for a in range(m.NUM_ANT):
            H[a][layers - 1] = (0, 0)
    else:
        y = [(0, 0)] * m.NUM_ANT
    return H, y, nv


@pytest.mark.parametrize("radius_mode", list(range(2, 8)))
def test_tie_leaf_keeps_the_sphere_armed(radius_mode):
    # A leaf at the ML distance that lowers a counter distance of an armed sphere to D would give it rho = 0.
    # The replay checks that the sphere stays armed with its radius, and that lam' reaches D only on a tie.
    rng = np.random.default_rng(100 + radius_mode)
    ties = 0
    for shape in ("zero column", "zero received"):
        for layers, qm in [(2, 2), (2, 4), (3, 2), (3, 4)]:
            for _ in range(3):
                H, y, nv = _tie_channel(rng, shape, layers, qm, 20)
                qr = m.qr_group(H, layers, m.ORDER_NATURAL)
                rot = m.rotate(qr, y, nv, qm, 2, 60)
                assert rot.rclip > 0
                full, states = _states(qr, rot, qm, radius_mode)
                ties += _check_radius(radius_mode, full, states, layers, qm)["tie"]
                for state in states[1:]:
                    lamp = _clipped(state, rot, radius_mode, layers, qm)
                    assert all(lam == state.d_ml for lam, clipped in zip(state.lam, lamp) if clipped == state.d_ml)
    print(f"{ties} tie leaves on armed spheres")
    assert ties > 0


@pytest.mark.parametrize("radius_mode", list(range(2, 8)))
def test_zero_llrs_are_exact_ties(radius_mode):
    # Same REs under every code, unlimited and budgeted
    rng = np.random.default_rng(110)
    zeros = 0
    for i in range(48):
        shape = "zero column" if i % 4 else "zero received"
        H, y, nv = _tie_channel(rng, shape, 4, 4, 20)
        grant = 48 if i % 3 == 0 else None
        det = m.detect(H, y, nv, _cfg(4, 4, m.ORDER_NATURAL, radius_mode, 2, 60), node_limit=grant)
        assert det.rot.rclip > 0
        assert det.res.ending == ("grant" if grant else "done")
        out_lam = m.output_bits(det.qr, det.res.lam, 4)
        for value, lam in zip(det.llr, out_lam):
            assert (value == 0) == (lam == det.res.d_ml), (i, det.llr)
        zeros += det.llr.count(0)
        if shape == "zero column" and not grant:
            assert det.llr[12:] == [0, 0, 0, 0]
    print(f"{zeros} zero LLRs")
    assert zeros > 0


def test_one_sphere_schemes_agree():
    # Every new ML point changes a bit of the only sphere, so scheme 2 has no other sphere to arm
    rng = np.random.default_rng(89)
    for layers, qm, snr in [(4, 4, 10), (4, 4, 20), (2, 6, 15), (4, 2, 5), (3, 8, 25)]:
        for i in range(8):
            H, _, y, nv, _ = random_re(rng, layers, qm, snr)
            qr = m.qr_group(H, layers, i % 2)
            rot = m.rotate(qr, y, nv, qm, 3, 127)
            grant = None if i % 2 else 64
            first = m.search(qr, rot, qm, m.RADIUS_ONE_SPHERE_S1, grant)
            second = m.search(qr, rot, qm, m.RADIUS_ONE_SPHERE_S2, grant)
            assert first == second


def test_node_count_falls_with_the_radius():
    # Same RE under every code: none, then fixed, then each adaptive code. This order is expected, not
    # implied by the rules, so a failure is reported with the counts.
    rng = np.random.default_rng(90)
    reversed_cases = []
    for layers, qm, snr in [(2, 4, 10), (4, 2, 5), (4, 4, 10), (4, 4, 20), (4, 4, 30), (2, 6, 20)]:
        for i in range(15):
            H, _, y, nv, _ = random_re(rng, layers, qm, snr)
            qr = m.qr_group(H, layers, m.ORDER_NATURAL)
            rot = m.rotate(qr, y, nv, qm, 3, 127)
            nodes = [m.search(qr, rot, qm, mode).nodes for mode in m.RADIUS_CODES]
            if not (nodes[0] >= nodes[1] >= max(nodes[2:])):
                reversed_cases.append((layers, qm, snr, i, nodes))
    assert not reversed_cases, reversed_cases


def test_engine_lam_carries_the_sphere_clip():
    rng = np.random.default_rng(91)
    for radius_mode in m.RADIUS_CODES:
        for layers, qm, snr in [(4, 4, 15), (2, 6, 20), (3, 2, 5)]:
            for i in range(6):
                H, _, y, nv, _ = random_re(rng, layers, qm, snr)
                qr = m.qr_group(H, layers, i % 2)
                rot = m.rotate(qr, y, nv, qm, 3, 40 + 10 * i)
                res = m.search(qr, rot, qm, radius_mode, None if i % 3 else 2 * layers + 4 * i)
                record = m.engine_lam(res, qm, layers, radius_mode)
                spheres = _spheres(radius_mode, layers, qm)
                for b, value in enumerate(res.lam):
                    expected = value
                    if value != m.DMAX and spheres is not None:
                        expected = min(value, res.d_ml + res.rho[spheres[b]], m.DMAX)
                    assert record[b] == expected

                # The LLR unit applies D + RCLIP alone to the record and gives the model's LLRs
                mode = m.RADIUS_NONE if radius_mode == m.RADIUS_NONE else m.RADIUS_FIXED
                unit = [m.llr_magnitude(record[b], res.d_ml, rot, 40 + 10 * i, mode) for b in range(layers * qm)]
                unit = [-mag if bit else mag for mag, bit in zip(unit, res.ml_bits)]
                assert m.output_bits(qr, unit, qm) == m.llrs(qr, rot, res, qm, 40 + 10 * i, radius_mode)
                completion = SimpleNamespace(lam=record, d_ml=res.d_ml, ml_bits=res.ml_bits)
                assert m.llrs(qr, rot, completion, qm, 40 + 10 * i, radius_mode) == m.output_bits(qr, unit, qm)


# TAIL


def _tail_case(rng, layers, qm, snr, radius_mode, order_mode=1):
    H, _, y, nv, _ = random_re(rng, layers, qm, snr)
    qr = m.qr_group(H, layers, order_mode)
    rot = m.rotate(qr, y, nv, qm, 3, 60)
    return qr, rot


def _short_tail_cases(seed, layers, radius_mode, count, most):
    # Cases at 16-QAM and 10 dB whose search without a tail takes at most `most` nodes, with that search
    rng = np.random.default_rng(seed)
    for _ in range(count):
        qr, rot = _tail_case(rng, layers, 4, 10, radius_mode)
        plain = m.search(qr, rot, 4, radius_mode)
        if plain.nodes <= most:
            yield qr, rot, plain


def _leaf_distances(trace, layers):
    # Node count and ML distance before every turn
    d_ml = m.DMAX
    out = []
    for t, turn in enumerate(trace):
        out.append((layers + t, d_ml))
        if turn.rule == "leaf" and (t == 0 or turn.ped < d_ml):
            d_ml = turn.ped
    return out


TAIL_CASES = [(2, 4, 8), (3, 4, 10), (4, 2, 5), (4, 4, 15), (2, 6, 15), (1, 4, 10)]


@pytest.mark.parametrize("radius_mode", list(m.RADIUS_CODES))
def test_tail_turns_follow_d(radius_mode):
    # Thresholds and tests as replayed by the turn checker, switched to D from node A + 1, and an exhausted
    # tail ends on the exhaustive ML distance
    rng = np.random.default_rng(700 + radius_mode)
    tails = exhausted = 0
    for layers, qm, snr in TAIL_CASES:
        for i in range(5):
            qr, rot = _tail_case(rng, layers, qm, snr, radius_mode, i % 2)
            plain = m.search(qr, rot, qm, radius_mode)
            if plain.nodes > 300:
                continue
            avg = layers + int(rng.integers(0, max(1, plain.nodes // 2)))
            full, states = _states(qr, rot, qm, radius_mode, avg)
            _check_turns(qr, rot, qm, radius_mode, full, states, avg)
            assert full.tail == (full.nodes > avg)
            assert full.trace[:avg - layers + 1] == plain.trace[:avg - layers + 1]
            tails += full.tail
            if full.ending == "done":
                d_min, points, _ = _brute_force(qr, rot, qm, full.ml_bits)
                assert full.d_ml == d_min
                assert full.ml_bits in points
                exhausted += full.tail
    print(f"{tails} tails, {exhausted} exhausted")
    assert tails >= 10 and exhausted >= 10


def test_tail_switch_node():
    # Node A + 1 is the first that can differ from the search without a tail, and some RE differs there
    rng = np.random.default_rng(710)
    at_switch = 0
    for _ in range(40):
        qr, rot = _tail_case(rng, 4, 4, 10, m.RADIUS_PER_LAYER_S1)
        plain = m.search(qr, rot, qm=4, radius_mode=m.RADIUS_PER_LAYER_S1)
        for avg in range(4, min(plain.nodes, 60)):
            res = m.search(qr, rot, 4, m.RADIUS_PER_LAYER_S1, None, avg)
            first = next((t for t, (a, b) in enumerate(zip(res.trace, plain.trace)) if a != b), None)
            if first is not None:
                assert 4 + first >= avg + 1
                at_switch += 4 + first == avg + 1
            assert res.tail == (res.nodes > avg)
            assert m.tail_status(res.nodes, avg) == int(res.tail)
            assert m.tail_status(res.nodes, avg, unlimited=True) == 0
    assert at_switch >= 20


def test_tail_node_fails_the_new_test():
    # A pending node above the leaves, below the largest relevant lam' but not below D, passes without a
    # tail and fails as the first tail node
    found = 0
    for qr, rot, plain in _short_tail_cases(720, 4, m.RADIUS_FIXED, 60, 200):
        states = _states(qr, rot, 4, m.RADIUS_FIXED)[1]
        for t, turn in enumerate(plain.trace[1:], start=1):
            state = states[t]
            if turn.sym is None or turn.rule != "descend" or turn.ped < state.d_ml:
                continue

            # The same turn as the first of a tail
            avg = 4 - 1 + t
            res = m.search(qr, rot, 4, m.RADIUS_FIXED, avg + 1, avg)
            assert res.trace[:t] == plain.trace[:t]
            assert res.trace[t].sym == turn.sym and res.trace[t].ped == turn.ped
            assert res.trace[t].rule == "skip"
            assert res.tail and res.ending == "grant"
            found += 1
            break
    assert found >= 5


def test_tail_on_first_leaf():
    # A = L: the first leaf passes as always and the tail starts at node L + 1
    rng = np.random.default_rng(730)
    for layers in (2, 3, 4):
        qr, rot = _tail_case(rng, layers, 4, 10, m.RADIUS_PER_LAYER_S1)
        res = m.search(qr, rot, 4, m.RADIUS_PER_LAYER_S1, None, layers)
        assert res.trace[0] == m.Turn(0, "leaf", rot.babai[0], rot.ped[0], 0, 0, 0)
        for node, d_ml in _leaf_distances(res.trace, layers)[1:]:
            turn = res.trace[node - layers]
            if turn.sym is not None and turn.level > 0:
                assert (turn.rule in ("descend", "leaf")) == (turn.ped < d_ml)
        assert res.tail == (res.nodes > layers)
        full, states = _states(qr, rot, 4, m.RADIUS_PER_LAYER_S1, layers)
        _check_turns(qr, rot, 4, m.RADIUS_PER_LAYER_S1, full, states, layers)


def test_tail_finds_new_ml_point():
    # A tail leaf below D is a new ML point: the changed bits take the old D, the leaf bits their counter
    # distances, and the exhausted tail ends on the ML distance of the quantized inputs
    found = 0
    for qr, rot, plain in _short_tail_cases(740, 3, m.RADIUS_NONE, 80, 300):
        for avg in range(3, min(plain.nodes, 40)):
            res = m.search(qr, rot, 4, m.RADIUS_NONE, None, avg)
            distances = dict(_leaf_distances(res.trace, 3))
            leaves = [t for t, turn in enumerate(res.trace)
                      if turn.rule == "leaf" and 3 + t > avg and turn.ped < distances[3 + t]]
            if not leaves:
                continue
            t = leaves[0]
            before = m.search(qr, rot, 4, m.RADIUS_NONE, 3 + t - 1, avg)
            after = m.search(qr, rot, 4, m.RADIUS_NONE, 3 + t, avg)
            assert res.trace[t].ped < before.d_ml
            assert after.d_ml == res.trace[t].ped
            for b in range(4, 12):
                changed = after.ml_bits[b] != before.ml_bits[b]
                assert after.lam[b] == (before.d_ml if changed else before.lam[b])
            for b in range(4):
                assert res.trace[t].ped <= after.lam[b] <= max(before.d_ml, before.lam[b])
            assert res.ending == "done"
            d_min, points, _ = _brute_force(qr, rot, 4, res.ml_bits)
            assert res.d_ml == d_min and res.ml_bits in points
            found += 1
            break
    assert found >= 5


def test_tail_with_one_layer():
    # L = 1 ends on its first leaf, so it never counts node A + 1
    rng = np.random.default_rng(750)
    for qm in (2, 4, 6, 8):
        qr, rot = _tail_case(rng, 1, qm, 10, m.RADIUS_PER_LAYER_S1)
        for avg in (1, 2, 64):
            res = m.search(qr, rot, qm, m.RADIUS_PER_LAYER_S1, avg, avg)
            assert res.nodes == 1 and res.ending == "done" and not res.tail


def test_tail_grant_gives_prefix():
    # A budgeted RE replays from its node count and grant, in or out of the tail, as a cut or an exhausted
    # grant leaves it
    rng = np.random.default_rng(760)
    for layers, qm, radius_mode in ((4, 4, 4), (4, 6, 1), (2, 8, 6), (3, 4, 0)):
        H, _, y, nv, _ = random_re(rng, layers, qm, 10)
        cfg = m.Config(layers, qm, m.ORDER_SORTED, radius_mode, 3, 127, avg=layers + 6)
        full = m.detect(H, y, nv, cfg)
        for grant in range(layers, full.res.nodes + 1):
            part = m.detect(H, y, nv, cfg, node_limit=grant, qr=full.qr)
            assert part.res.trace == full.res.trace[:grant - layers + 1]
            assert part.res.tail == (grant > layers + 6)
            _check_signs(part, radius_mode)
        plain = m.detect(H, y, nv, m.Config(layers, qm, m.ORDER_SORTED, radius_mode, 3, 127))
        assert plain.res.trace[:7] == full.res.trace[:7]


def _switched_order(res):
    return [(turn.level, turn.sym, turn.ped) for turn in res.trace]


@pytest.mark.parametrize("radius_mode", list(m.RADIUS_CODES))
def test_tail_leaf_updates_keep_the_node_order(radius_mode):
    # Tail leaves tested and updated as usual, against the same tail with its leaves tested with D alone:
    # the same nodes in the same order, the same ML point, and only the counter distances differ
    rng = np.random.default_rng(780 + radius_mode)
    res_count = lowered = 0
    for layers, qm, snr in TAIL_CASES + [(4, 6, 15), (3, 8, 20), (4, 8, 25)]:
        for i in range(12):
            qr, rot = _tail_case(rng, layers, qm, snr, radius_mode, i % 2)
            plain = m.search(qr, rot, qm, radius_mode, 2000)
            avg = layers + int(rng.integers(0, max(1, min(plain.nodes, 200) // 2)))
            grant = min(plain.nodes + 50, 2000)
            usual = m.search(qr, rot, qm, radius_mode, grant, avg)
            switched = m.search(qr, rot, qm, radius_mode, grant, avg, switch_leaves=True)
            assert _switched_order(usual) == _switched_order(switched)
            assert (usual.nodes, usual.ending, usual.tail) == (switched.nodes, switched.ending, switched.tail)
            assert (usual.d_ml, usual.ml_bits) == (switched.d_ml, switched.ml_bits)
            assert all(a <= b for a, b in zip(usual.lam, switched.lam))
            res_count += 1
            lowered += usual.lam != switched.lam
    print(f"{res_count} REs, {lowered} with counter distances lowered by tail leaves")
    assert res_count >= 100 and lowered >= 5


def _tie_case():
    # Two layers on their own antennas. The in-phase part of layer 1 lies halfway between -1 and +1, so the
    # leaf under the other level-1 symbol ties with the first leaf.
    scale = 2048
    H = [[[0, 0], [0, 0]] for _ in range(4)]
    H[0][0] = [scale, 0]
    H[1][1] = [scale, 0]
    y = [[0, 0] for _ in range(4)]
    y[0] = [int(0.3 * scale), int(0.4 * scale)]
    y[1] = [0, int(0.5 * scale)]
    qr = m.qr_group(H, 2, m.ORDER_NATURAL)
    return qr, m.rotate(qr, y, 36045, 2, 3, 127)


@pytest.mark.parametrize("radius_mode", [m.RADIUS_NONE, m.RADIUS_PER_LAYER_S1])
def test_tail_tie_llr(radius_mode):
    # A = L = 2: the tied leaf is the second leaf, in the tail, at d = D. It updates the counter distance of
    # the tied bit to D, so that LLR is 0 as without a tail, where a leaf tested with D would leave the clip.
    qr, rot = _tie_case()
    res = m.search(qr, rot, 2, radius_mode, None, 2)
    leaves = [turn for turn in res.trace if turn.rule == "leaf"]
    assert len(leaves) == 2 and leaves[1].ped == leaves[0].ped == res.d_ml
    assert res.tail and res.ending == "done"
    llr = m.llrs(qr, rot, res, 2, 127, radius_mode)
    tied = [b for b, value in enumerate(llr) if value == 0]
    assert len(tied) == 1
    plain = m.search(qr, rot, 2, radius_mode)
    assert m.llrs(qr, rot, plain, 2, 127, radius_mode)[tied[0]] == 0
    switched = m.search(qr, rot, 2, radius_mode, None, 2, switch_leaves=True)
    assert abs(m.llrs(qr, rot, switched, 2, 127, radius_mode)[tied[0]]) == 127


# GRANT, ENDING AND SIGNS


def test_grant_gives_prefix_of_unlimited_trace():
    rng = np.random.default_rng(21)
    cases = [(4, 4, 10, 0), (4, 6, 20, 1), (2, 8, 15, 1), (3, 4, 10, 0), (1, 6, 10, 0), (4, 4, 15, 2),
             (4, 4, 15, 3), (4, 6, 25, 4), (2, 8, 15, 5), (3, 4, 10, 6), (4, 2, 5, 7)]
    for layers, qm, snr, radius_mode in cases:
        for _ in range(3):
            H, _, y, nv, _ = random_re(rng, layers, qm, snr)
            cfg = _cfg(layers, qm, 1, radius_mode, 1, 40)
            full = m.detect(H, y, nv, cfg)
            assert full.res.ending == "done"
            assert full.res.nodes == layers - 1 + len(full.res.trace)
            step = max(1, (full.res.nodes - layers) // 40)
            for grant in list(range(layers, full.res.nodes, step)) + [full.res.nodes]:
                part = m.detect(H, y, nv, cfg, node_limit=grant, qr=full.qr)
                assert part.res.nodes == grant
                assert part.res.trace == full.res.trace[:grant - layers + 1]
                assert part.res.ending == ("done" if grant == full.res.nodes else "grant")
                _check_signs(part, radius_mode)


def test_first_turn_is_babai_leaf():
    rng = np.random.default_rng(22)
    for layers in (1, 2, 3, 4):
        H, _, y, nv, _ = random_re(rng, layers, 6, 20)
        det = m.detect(H, y, nv, _cfg(layers, 6), node_limit=layers)
        assert det.res.ending == ("done" if layers == 1 else "grant")
        assert det.res.trace == [m.Turn(0, "leaf", det.rot.babai[0], det.rot.ped[0], 0, 0, 0)]
        assert det.res.d_ml == det.rot.ped[0]
        babai_bits = [b for k in range(layers) for b in m.symbol_bits(6, *det.rot.babai[k])]
        assert det.res.ml_bits == babai_bits


def test_saturated_first_leaf_is_taken():
    # Equal columns of 1 LSB leave one nonzero row, and y near full scale saturates its center at 2^25
    H = [[(1, 0)] * 4 for _ in range(4)]
    y = [(32700, -32700), (32767, -32768), (32000, -32500), (32767, -32000)]
    for layers, qm in ((1, 2), (2, 4), (3, 6), (4, 8)):
        side = 1 << (qm // 2)
        clip = 90
        det = m.detect(H, y, m.nv_field(1000.0), _cfg(layers, qm, clip=clip), node_limit=layers)
        assert det.qr.zdiag == [False] + [True] * (layers - 1)
        assert det.rot.ped[0] == m.DMAX

        # Level 0 slices to the corner nearest the center, zero rows to the lowest amplitudes
        babai = [(side - 1, -(side - 1))] + [(-(side - 1), -(side - 1))] * (layers - 1)
        assert det.rot.babai == babai
        assert det.res.trace == [m.Turn(0, "leaf", babai[0], m.DMAX, 0, 0, 0)]
        assert det.res.d_ml == m.DMAX
        babai_bits = [b for sym in babai for b in m.symbol_bits(qm, *sym)]
        assert det.res.ml_bits == babai_bits
        assert det.res.lam == [m.DMAX] * (layers * qm)
        assert det.llr == [-clip if bit else clip for bit in m.output_bits(det.qr, babai_bits, qm)]


def test_saturated_leaves_after_the_first_fail():
    # QPSK on two layers: level 1 has a zero diagonal, so its children tie at 0 while every leaf saturates.
    # Each of the three other children descends to a saturated leaf that fails, then the root is done.
    H = [[(1, 0)] * 4 for _ in range(4)]
    y = [(32767, 32767)] * 4
    det = m.detect(H, y, m.nv_field(1000.0), _cfg(2, 2, clip=50))
    assert det.res.ending == "done"
    assert det.res.nodes == 1 + 1 + 3 * 2 + 1
    assert [turn.rule for turn in det.res.trace] == ["leaf"] + ["descend", "up"] * 3 + ["up"]
    assert det.res.trace[-1].sym is None
    assert det.res.ml_bits == m.symbol_bits(2, 1, 1) + m.symbol_bits(2, -1, -1)
    assert det.llr == [50, 50, -50, -50]


def test_saturated_children_are_never_offered():
    # Orthogonal columns of 1 LSB and a received vector at full scale along layer 1 saturate every child of
    # the root, so the first descent's selection clears every column and row and the root ends at once
    H = [[(1, 0), (1, 0)], [(1, 0), (1, 0)], [(1, 0), (-1, 0)], [(1, 0), (-1, 0)]]
    H = [row + [(0, 0)] * 2 for row in H]
    y = [(32767, 32767), (32767, 32767), (-32768, -32768), (-32768, -32768)]
    for radius_mode in m.RADIUS_CODES:
        det = m.detect(H, y, m.nv_field(1000.0), _cfg(2, 2, radius_mode=radius_mode, clip=50))
        assert det.qr.zdiag == [False, False] and det.rot.ped[1] == m.DMAX
        assert det.res.ending == "done"
        assert det.res.nodes == 3
        assert det.res.trace == [m.Turn(0, "leaf", det.rot.babai[0], m.DMAX, 0, 0, 0),
                                 m.Turn(1, "up", None, None, 0, 0, 0)]
        assert det.res.lam == [m.DMAX] * 4
        assert [abs(v) for v in det.llr] == [50] * 4


def _check_signs(det, radius_mode):
    qm = len(det.llr) // det.qr.layers
    assert all(abs(value) <= 127 for value in det.llr)
    out_bits = m.output_bits(det.qr, det.res.ml_bits, qm)
    out_lam = m.output_bits(det.qr, _clipped(det.res, det.rot, radius_mode, det.qr.layers, qm), qm)
    out_raw = m.output_bits(det.qr, det.res.lam, qm)
    for value, bit, lam, raw in zip(det.llr, out_bits, out_lam, out_raw):
        if value == 0:
            assert lam == raw == det.res.d_ml
        else:
            assert (value < 0) == (bit == 1)


def test_llr_sign_equals_ml_bit():
    rng = np.random.default_rng(23)
    for layers, qm, snr, radius_mode, grant in [(4, 6, 20, 1, 64), (4, 8, 25, 1, 64), (4, 4, 5, 0, 40),
                                                (2, 8, 10, 0, None), (3, 2, 0, 1, None), (1, 8, 10, 1, None),
                                                (4, 8, 20, 4, 64), (4, 6, 15, 5, 128), (4, 4, 10, 2, None),
                                                (2, 8, 15, 3, None), (4, 4, 20, 6, 100), (3, 6, 10, 7, None)]:
        for i in range(25):
            H, _, y, nv, _ = random_re(rng, layers, qm, snr)
            det = m.detect(H, y, nv, _cfg(layers, qm, i % 2, radius_mode, i % 4, 20 + 4 * i), node_limit=grant)
            _check_signs(det, radius_mode)


def test_rank_deficient_channel():
    rng = np.random.default_rng(24)
    for i in range(16):
        H, _, y, nv, _ = random_re(rng, 4, 4, 20)
        for a in range(4):
            H[a][3] = (0, 0)
        radius_mode = i % 8
        det = m.detect(H, y, nv, _cfg(4, 4, m.ORDER_NATURAL, radius_mode, 2, 60))
        assert det.qr.zdiag == [False, False, False, True]
        assert det.res.ending == "done"
        _check_signs(det, radius_mode)

        # A layer that reaches no antenna ties on every bit
        assert det.llr[12:] == [0, 0, 0, 0]
        assert all(v != 0 for v in det.llr[:12])


# LLR ARITHMETIC


def test_llr_rounding_rules():
    rot = m.RotResult([], [], [], [], invn=1, lsh=4, rclip=100)
    assert m.llr_magnitude(m.DMAX, 50, rot, 90, m.RADIUS_NONE) == 90
    assert m.llr_magnitude(50, 50, rot, 90, m.RADIUS_NONE) == 0
    # delta 1 is 1/16 of a step, so it rounds to zero and leaves as one step
    assert m.llr_magnitude(51, 50, rot, 90, m.RADIUS_NONE) == 1
    assert m.llr_magnitude(58, 50, rot, 90, m.RADIUS_NONE) == 1
    assert m.llr_magnitude(74, 50, rot, 90, m.RADIUS_NONE) == 2
    assert m.llr_magnitude(50 + 16 * 200, 50, rot, 90, m.RADIUS_NONE) == 90
    # Fixed clipping caps the counter distance at D + RCLIP
    assert m.llr_magnitude(50 + 16 * 200, 50, rot, 127, m.RADIUS_FIXED) == (100 + 8) >> 4
    # An adaptive code takes the smaller of D + RCLIP and D + rho, and never clips a bit that was not reached
    assert m.llr_magnitude(50 + 16 * 200, 50, rot, 127, m.RADIUS_PER_LAYER_S1, rho=40) == (40 + 8) >> 4
    assert m.llr_magnitude(50 + 16 * 200, 50, rot, 127, m.RADIUS_TWO_PER_LAYER_S2, rho=500) == (100 + 8) >> 4
    assert m.llr_magnitude(50 + 16 * 2, 50, rot, 127, m.RADIUS_ONE_SPHERE_S1, rho=40) == 2
    assert m.llr_magnitude(m.DMAX, 50, rot, 127, m.RADIUS_ONE_SPHERE_S2, rho=1) == 127
    # The smallest radius a leaf can set is 1, which still leaves one step
    assert m.llr_magnitude(50 + 16 * 2, 50, rot, 127, m.RADIUS_ONE_SPHERE_S2, rho=1) == 1
    assert m.llr_magnitude(m.DMAX - 1, m.DMAX - 5, rot, 127, m.RADIUS_FIXED) == 1
    small = m.RotResult([], [], [], [], invn=1 << 16, lsh=0, rclip=0)
    assert m.llr_magnitude(51, 50, small, 33, m.RADIUS_NONE) == 33


def test_rotation_scale_fields():
    H = [[(0, 0)] * 4 for _ in range(4)]
    for a in range(4):
        H[a][0] = (1000 * (a + 1), -500)
    qr = m.qr_group(H, 1, 0)
    nv = (3 << 12) | 0x600
    rot = m.rotate(qr, [(0, 0)] * 4, nv, 4, 2, 100)
    assert rot.invn == (1 << 27) // 0x600
    assert rot.lsh == 2 * qr.sh + 3 + 11 - 2
    assert rot.rclip == (100 * 0x600 * (1 << (3 + 2 * qr.sh))) >> 18
    assert m.rotate(qr, [(0, 0)] * 4, 0, 4, 0, 1).invn == 1 << 17


def test_noise_field():
    for sigma2 in (1, 7, 4095, 4096, 5000, 123456, 2.0 ** 26):
        nv = m.nv_field(sigma2)
        assert 0 <= nv < 1 << 16
        assert abs(m.nv_sigma2(nv) - sigma2) <= sigma2 * 2.0 ** -12 + 0.5
    assert m.nv_sigma2(0) == 1


def test_exhaustive_limit():
    H = [[(1, 0)] * 4 for _ in range(4)]
    with pytest.raises(ValueError):
        m.maxlog_float(H, [(0, 0)] * 4, 1.0, 6, 4)
    with pytest.raises(ValueError):
        m.ml_exhaustive(H, [(0, 0)] * 4, 6, 3)


# BUDGET POOL


def test_pool_directed():
    pool = m.Pool(1024)
    assert pool.dispatch(64, 512, 4) == 64
    assert pool.dispatch(64, 100, 4) == 64
    assert (pool.P, pool.B) == (1024, 0)
    assert pool.dispatch(64, 100, 4, trim=40) == 40
    assert pool.dispatch(64, 100, 4, trim=2) == 4
    assert pool.dispatch(8, 8, 4, unlimited=True) == m.NODE_LIMIT

    # Who asks
    assert m.asks_topup(64, 512, 64, 56, 4, 100)
    assert not m.asks_topup(64, 512, 64, 55, 4, 100)
    assert not m.asks_topup(64, 64, 64, 60, 4, 100)
    assert not m.asks_topup(64, 512, 40, 39, 4, 100)
    assert not m.asks_topup(64, 512, m.NODE_LIMIT, m.NODE_LIMIT - 1, 4, m.NODE_LIMIT)

    # Not with one layer, nor with no whole turn past the grant before the finish-by time
    assert m.asks_topup(1, 512, 1, 0, 2, 100)
    assert not m.asks_topup(1, 512, 1, 0, 1, 100)
    assert not m.asks_topup(64, 512, 64, 60, 4, 64)
    assert m.asks_topup(64, 512, 64, 60, 4, 65)

    # Two REs of average 64 run short, one with cap 512 and one with cap 100
    assert pool.topup(512, 64) == 32
    assert pool.topup(512, 96) == 32
    assert (pool.P, pool.B) == (960, 64)
    assert pool.topup(100, 64) == 32
    assert pool.topup(100, 96) == 4
    assert pool.topup(100, 100) == 0
    assert (pool.P, pool.B) == (924, 100)
    pool.complete(64, 128, 100)
    assert (pool.P, pool.B) == (952, 36)
    pool.complete(64, 100, 100)
    assert (pool.P, pool.B) == (952, 0)

    # Early finishers refill the pool up to the ceiling
    pool.complete(64, 64, 4)
    assert (pool.P, pool.B) == (1012, 0)
    pool.complete(64, 40, 10)
    assert (pool.P, pool.B) == (1024, 0)


def test_pool_trimmed_grant_returns_the_rest():
    pool = m.Pool(1024)
    assert pool.topup(512, 64) == 32
    pool.complete(64, 96, 96)
    assert (pool.P, pool.B) == (992, 0)

    # A grant trimmed below A returns A - g at dispatch, up to the ceiling
    assert pool.dispatch(64, 100, 4, trim=40) == 40
    assert (pool.P, pool.B) == (1016, 0)
    assert pool.dispatch(64, 100, 4, trim=2) == 4
    assert (pool.P, pool.B) == (1024, 0)
    assert pool.dispatch(64, 100, 4, trim=64) == 64
    assert pool.dispatch(64, 100, 4, trim=500) == 64
    assert (pool.P, pool.B) == (1024, 0)

    # With nodes lent out the ceiling is POOL_MAX - B
    assert pool.topup(512, 64) == 32
    assert pool.topup(512, 96) == 32
    assert (pool.P, pool.B) == (960, 64)
    assert pool.dispatch(64, 512, 4, trim=60) == 60
    assert (pool.P, pool.B) == (960, 64)
    pool.complete(64, 128, 120)
    assert (pool.P, pool.B) == (968, 0)
    assert pool.dispatch(32, 512, 2, trim=10) == 10
    assert (pool.P, pool.B) == (990, 0)

    # The trimmed RE lends nothing and never asks, so its completion returns only g - n
    assert not m.asks_topup(32, 512, 10, 9, 2, 100)
    pool.complete(32, 10, 7)
    assert (pool.P, pool.B) == (993, 0)

    # A completion, a trimmed dispatch and a top-up in one cycle, in that order
    assert pool.cycle(completion=(64, 64, 60), dispatch=(64, 128, 4, 20), request=(128, 64)) == (20, 32)
    assert (pool.P, pool.B) == (992, 32)


def test_pool_empty_and_same_cycle():
    pool = m.Pool(512)
    grant = 16
    while True:
        amount = pool.topup(512, grant)
        if amount == 0:
            break
        grant += amount
    assert grant == 512 and (pool.P, pool.B) == (16, 496)
    assert pool.topup(512, 16) == 16
    assert pool.topup(512, 32) == 0
    assert (pool.P, pool.B) == (0, 512)

    # The completion frees 12 nodes before the dispatch and the waiting request in the same cycle
    assert pool.cycle(completion=(16, 512, 500), dispatch=(16, 64, 2), request=(512, 32)) == (16, 12)
    assert (pool.P, pool.B) == (0, 28)
    pool.complete(16, 44, 30)
    assert (pool.P, pool.B) == (14, 0)


def _pool_ceiling(pool_max, credits):
    # Closed form of P <- min(P + c, ceiling) from a full pool, free and lent nodes counted together
    total = pool_max + sum(credits)
    rest = 0
    for credit in reversed(credits):
        total = min(total, pool_max + rest)
        rest += credit
    return total


@pytest.mark.parametrize("pool_max", [512, 1024, 4095])
def test_pool_random_contexts(pool_max):
    rng = np.random.default_rng(30 + pool_max)
    pool = m.Pool(pool_max)
    live = []
    credits = []
    turn = 0
    lent = waits = clamps = trimmed = 0
    for cycle in range(20000):
        draining = cycle >= 18000

        # Completion of one ended RE. Free and lent nodes together move by A - n for an RE that kept A, and
        # by g - n for a trimmed one, whose A - g went back at dispatch.
        completion = None
        ended = [i for i, c in enumerate(live) if c["nodes"] in (c["grant"], c["need"])]
        total = pool.P + pool.B
        if ended:
            ctx = live.pop(ended[0])
            completion = (ctx["avg"], ctx["grant"], ctx["nodes"])
            credits.append(min(ctx["grant"], ctx["avg"]) - ctx["nodes"])
            if total + credits[-1] > pool_max:
                clamps += 1
            total = min(pool_max, total + credits[-1])

        # Dispatch
        dispatch = None
        if not draining and len(live) < 16 and rng.random() < 0.3:
            layers = int(rng.integers(1, 5))
            avg = int(rng.integers(layers, 129))
            cap = int(rng.integers(avg, 513))
            trim = int(rng.integers(1, 600)) if rng.random() < 0.2 else None
            dispatch = (avg, cap, layers, trim)
            expected = avg if trim is None else max(layers, min(avg, trim))
            need = int(rng.integers(layers, avg + 1 if rng.random() < 0.5 else 700))
            live.append(dict(avg=avg, cap=cap, grant=expected, nodes=layers - 1, need=need, layers=layers))
            if expected < avg:
                credits.append(avg - expected)
                trimmed += 1
                if total + credits[-1] > pool_max:
                    clamps += 1

        # One top-up request, contexts in turn
        request = None
        asking = [c for c in live if c["nodes"] < min(c["grant"], c["need"])
                  and m.asks_topup(c["avg"], c["cap"], c["grant"], c["nodes"], c["layers"], m.NODE_LIMIT)]
        if asking:
            turn += 1
            ctx = asking[turn % len(asking)]
            request = (ctx["cap"], ctx["grant"])

        grant, amount = pool.cycle(completion, dispatch, request)
        if dispatch is not None:
            assert grant == live[-1]["grant"]
        if request is not None:
            assert amount == min(32, ctx["cap"] - ctx["grant"], pool.P + amount)
            waits += amount == 0
            lent += amount
            ctx["grant"] += amount

        # Searching contexts spend nodes
        for c in live:
            if c["nodes"] < min(c["grant"], c["need"]) and rng.random() < 0.6:
                c["nodes"] += 1

        assert pool.P >= 0 and pool.P + pool.B <= pool_max
        assert pool.B == sum(max(0, c["grant"] - c["avg"]) for c in live)

    assert not live and pool.B == 0
    assert pool.P == _pool_ceiling(pool_max, credits)
    assert lent > 0 and waits > 0 and clamps > 0 and trimmed > 0, (lent, waits, clamps, trimmed)


def test_pool_topup_at_completion():
    # A = L = 4 with C = 512 asks from dispatch, and its first turn makes n = g = 4 with the grant held at its
    # start. A top-up served while that turn is in flight goes back at completion.
    pool = m.Pool(1024)
    assert pool.dispatch(4, 512, 4, context="a") == 4
    assert pool.topup(512, 4, context="a") == 32
    assert (pool.P, pool.B) == (992, 32)
    pool.complete(4, 4, 4, context="a")
    assert (pool.P, pool.B) == (1024, 0)

    # A request of the completing context in the cycle of its completion is not served, not even later
    assert pool.dispatch(4, 512, 4, context="b") == 4
    assert pool.cycle(completion=(4, 4, 4, False, "b"), request=(512, 4, None, "b")) == (None, None)
    assert (pool.P, pool.B) == (1024, 0)
    assert pool.topup(512, 4, context="b") is None
    assert (pool.P, pool.B) == (1024, 0)

    # Thirty-two such REs leave the pool full
    for index in range(32):
        pool.dispatch(4, 512, 4, context=index)
        assert pool.topup(512, 4, context=index) == 32
        pool.complete(4, 4, 4, context=index)
    assert (pool.P, pool.B) == (1024, 0)


def test_pool_topup_room():
    # d is limited to the nodes that fit before the finish-by time, and a size below 32 applies as set
    pool = m.Pool(1024)
    assert pool.topup(512, 64, room=4) == 4
    assert pool.topup(512, 68, room=40) == 32
    assert (pool.P, pool.B) == (988, 36)
    small = m.Pool(1024, topup_max=8)
    assert small.topup(512, 64) == 8
    assert small.topup(70, 64, room=20) == 6
    assert m.asks_topup(64, 512, 64, 60, 4, 100, ask=4)
    assert not m.asks_topup(64, 512, 64, 59, 4, 100, ask=4)


@pytest.mark.parametrize("finish", ["loose", "tight"])
def test_schedule_lends_only_to_live_contexts(finish):
    # Every cycle of the schedule checks that B is the lent parts of the live contexts. An RE ended by its
    # grant counted exactly the grant of its last turn. With queue waits that eat into the finish-by times
    # (tight), no top-up goes past the last whole turn, so no RE is cut.
    rng = np.random.default_rng(800 + (finish == "tight"))
    jobs = []
    for _ in range(1500 if finish == "loose" else 800):
        layers = int(rng.integers(1, 5))
        if finish == "loose":
            avg = int(rng.integers(layers, 17))
            cap = int(rng.integers(avg, 129))
            done_at = int(rng.integers(layers, 300)) if rng.random() < 0.8 else None
        else:
            avg = int(rng.integers(100, 400))
            cap = min(512, avg + int(rng.integers(0, 80)))
            done_at = int(rng.integers(layers, 300)) if rng.random() < 0.3 else None
        jobs.append(sched.Job(layers, avg, cap, done_at))
    outcomes, _ = sched.schedule(jobs, pool_max=512, line_rate=2.0 if finish == "loose" else 3.0)
    late = 0
    for job, out in zip(jobs, outcomes):
        assert out.nodes <= out.grant
        if out.ending == "grant":
            assert out.nodes == out.grant
        if job.layers == 1:
            assert out.topups == 0
        late += out.late
    assert {out.ending for out in outcomes} >= {"done", "grant"}
    if finish == "loose":
        assert late > 0
    else:
        assert sum(out.ending == "cut" for out in outcomes) == 0
        assert sum(out.grant < job.avg for job, out in zip(jobs, outcomes)) > 0
        assert sum(out.topups for out in outcomes) > 0
