import itertools
import os
import sys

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
        assert all(flag == (d < m.ZERO_DIAG_MIN) for flag, d in zip(sorted_qr.zdiag, sorted_qr.D))


def test_duplicate_column_is_flagged():
    rng = np.random.default_rng(6)
    for trial in range(40):
        H = random_channel(rng, 4, 4, float(2.0 ** rng.uniform(5, 13.3)))
        source, target = (int(v) for v in rng.choice(4, 2, replace=False))
        for a in range(4):
            H[a][target] = H[a][source]
        for order_mode in (m.ORDER_NATURAL, m.ORDER_SORTED):
            qr = m.qr_group(H, 4, order_mode)
            assert sum(qr.zdiag) == 1, (trial, order_mode, qr.D)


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
    assert pool.dispatch(64, 512, 4) == 512
    assert (pool.P, pool.B) == (576, 448)
    assert pool.dispatch(64, 100, 4, trim=80) == 80
    assert (pool.P, pool.B) == (560, 464)
    pool.complete(64, 512, 20)
    assert (pool.P, pool.B) == (1008, 16)
    pool.complete(64, 80, 80)
    assert (pool.P, pool.B) == (1008, 0)
    assert pool.dispatch(8, 8, 4, unlimited=True) == m.NODE_LIMIT


def test_pool_random_invariants():
    rng = np.random.default_rng(30)
    for pool_max in (512, 1024, 4095):
        pool = m.Pool(pool_max)
        live = []
        for _ in range(3000):
            if live and (len(live) > 60 or rng.random() < 0.5):
                avg, grant, layers = live.pop(int(rng.integers(len(live))))
                pool.complete(avg, grant, int(rng.integers(layers, grant + 1)))
            else:
                layers = int(rng.integers(1, 5))
                avg = int(rng.integers(layers, 129))
                cap = int(rng.integers(avg, 513))
                trim = int(rng.integers(1, 600)) if rng.random() < 0.2 else None
                p_before = pool.P
                grant = pool.dispatch(avg, cap, layers, trim)
                assert layers <= grant <= cap
                assert grant <= avg + p_before
                live.append((avg, grant, layers))
            assert pool.P >= 0 and pool.P + pool.B <= pool_max
