import itertools
import os
import sys
from math import isqrt

import numpy as np
import pytest
from py3gpp import nrSymbolModulate

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hsd_model as m  # noqa: E402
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


def test_level_enumeration_order():
    rng = np.random.default_rng(4)
    for qm in (2, 4, 6, 8):
        side = 1 << (qm // 2)
        for _ in range(50):
            r = int(rng.integers(1, 1 << 18))
            e = (int(rng.integers(-side * r, side * r)), int(rng.integers(-side * r, side * r)))
            level = m._Level(e, r, side)
            children = [level.first()]
            while True:
                sym, inc = level.next()
                if sym is None:
                    break
                children.append((sym, inc))
            assert len(children) == side * side
            assert len({sym for sym, _ in children}) == side * side
            incs = [inc for _, inc in children]
            assert incs == sorted(incs)
            assert all(inc == m.increment(e, r, *sym) for sym, inc in children)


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


# GRANT, ENDING AND SIGNS


def test_grant_gives_prefix_of_unlimited_trace():
    rng = np.random.default_rng(21)
    for layers, qm, snr, radius_mode in [(4, 4, 10, 0), (4, 6, 20, 1), (2, 8, 15, 1), (3, 4, 10, 0), (1, 6, 10, 0)]:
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
                _check_signs(part)


def test_first_turn_is_babai_leaf():
    rng = np.random.default_rng(22)
    for layers in (1, 2, 3, 4):
        H, _, y, nv, _ = random_re(rng, layers, 6, 20)
        det = m.detect(H, y, nv, _cfg(layers, 6), node_limit=layers)
        assert det.res.ending == ("done" if layers == 1 else "grant")
        assert det.res.trace == [(0, "leaf", det.rot.babai[0], det.rot.ped[0])]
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
        assert det.res.trace == [(0, "leaf", babai[0], m.DMAX)]
        assert det.res.d_ml == m.DMAX
        babai_bits = [b for sym in babai for b in m.symbol_bits(qm, *sym)]
        assert det.res.ml_bits == babai_bits
        assert det.res.lam == [m.DMAX] * (layers * qm)
        assert det.llr == [-clip if bit else clip for bit in m.output_bits(det.qr, babai_bits, qm)]


def test_saturated_leaves_after_the_first_fail():
    # QPSK on two layers: three more children of level 1 each descend to a saturated leaf and fail there,
    # then the exhausted level fails at the root
    H = [[(1, 0)] * 4 for _ in range(4)]
    y = [(32767, 32767)] * 4
    det = m.detect(H, y, m.nv_field(1000.0), _cfg(2, 2, clip=50))
    assert det.res.ending == "done"
    assert det.res.nodes == 1 + 1 + 3 * 2 + 1
    assert [step for _, step, _, _ in det.res.trace] == ["leaf"] + ["descend", "fail"] * 3 + ["fail"]
    assert det.res.ml_bits == m.symbol_bits(2, 1, 1) + m.symbol_bits(2, -1, -1)
    assert det.llr == [50, 50, -50, -50]


def _check_signs(det):
    assert all(abs(value) <= 127 for value in det.llr)
    out_bits = m.output_bits(det.qr, det.res.ml_bits, len(det.llr) // det.qr.layers)
    out_lam = m.output_bits(det.qr, det.res.lam, len(det.llr) // det.qr.layers)
    for value, bit, lam in zip(det.llr, out_bits, out_lam):
        if value == 0:
            assert lam == det.res.d_ml
        else:
            assert (value < 0) == (bit == 1)


def test_llr_sign_equals_ml_bit():
    rng = np.random.default_rng(23)
    for layers, qm, snr, radius_mode, grant in [(4, 6, 20, 1, 64), (4, 8, 25, 1, 64), (4, 4, 5, 0, 40),
                                                (2, 8, 10, 0, None), (3, 2, 0, 1, None), (1, 8, 10, 1, None)]:
        for i in range(25):
            H, _, y, nv, _ = random_re(rng, layers, qm, snr)
            det = m.detect(H, y, nv, _cfg(layers, qm, i % 2, radius_mode, i % 4, 20 + 4 * i), node_limit=grant)
            _check_signs(det)


def test_rank_deficient_channel():
    rng = np.random.default_rng(24)
    for i in range(10):
        H, _, y, nv, _ = random_re(rng, 4, 4, 20)
        for a in range(4):
            H[a][3] = (0, 0)
        det = m.detect(H, y, nv, _cfg(4, 4, m.ORDER_NATURAL, i % 2, 2, 60))
        assert det.qr.zdiag == [False, False, False, True]
        assert det.res.ending == "done"
        _check_signs(det)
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
    assert m.asks_topup(64, 512, 64, 56)
    assert not m.asks_topup(64, 512, 64, 55)
    assert not m.asks_topup(64, 64, 64, 60)
    assert not m.asks_topup(64, 512, 40, 39)
    assert not m.asks_topup(64, 512, m.NODE_LIMIT, m.NODE_LIMIT - 1)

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
    lent = waits = clamps = 0
    for cycle in range(20000):
        draining = cycle >= 18000

        # Completion of one ended RE
        completion = None
        ended = [i for i, c in enumerate(live) if c["nodes"] in (c["grant"], c["need"])]
        if ended:
            ctx = live.pop(ended[0])
            completion = (ctx["avg"], ctx["grant"], ctx["nodes"])
            credits.append(min(ctx["grant"], ctx["avg"]) - ctx["nodes"])
            if pool.P + pool.B + credits[-1] > pool_max:
                clamps += 1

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
            live.append(dict(avg=avg, cap=cap, grant=expected, nodes=layers - 1, need=need))

        # One top-up request, contexts in turn
        request = None
        asking = [c for c in live if c["nodes"] < min(c["grant"], c["need"])
                  and m.asks_topup(c["avg"], c["cap"], c["grant"], c["nodes"])]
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
    assert lent > 0 and waits > 0 and clamps > 0, (lent, waits, clamps)
