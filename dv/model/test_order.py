import os
import sys
from itertools import permutations
from math import factorial

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hsd_model as m  # noqa: E402
import hsd_order as o  # noqa: E402
from hsd_channel import random_channel, random_re  # noqa: E402

QMS = (2, 4, 6, 8)
HADAMARD = ((1, 1, 1, 1), (1, -1, 1, -1), (1, 1, -1, -1), (1, -1, -1, 1))
UNITS = ((1, 0), (0, 1), (-1, 0), (0, -1))


# STIMULUS


def on_antennas(columns):
    """H[a][l] from columns given as {antenna: (re, im)}."""
    return [[column.get(a, (0, 0)) for column in columns] for a in range(m.NUM_ANT)]


def int_channel(rng, layers, top=(1 << 15) - 1):
    amp = int(min(top, (1 << int(rng.integers(1, 16))) - 1))
    return [[(int(rng.integers(-amp, amp + 1)), int(rng.integers(-amp, amp + 1))) for _ in range(layers)]
            for _ in range(m.NUM_ANT)]


def int_pilot(rng, top=(1 << 15) - 1):
    amp = int(min(top, (1 << int(rng.integers(0, 16))) - 1))
    return [(int(rng.integers(-amp, amp + 1)), int(rng.integers(-amp, amp + 1))) for _ in range(m.NUM_ANT)]


def hadamard_channel(rng, layers):
    # Orthogonal columns of power-of-two norm make every R diagonal and M_k exact
    top = int(rng.integers(6, 15))
    columns = rng.permutation(4)[:layers]
    ant_units = [UNITS[int(rng.integers(4))] for _ in range(m.NUM_ANT)]
    H = [[None] * layers for _ in range(m.NUM_ANT)]
    for l, column in enumerate(columns):
        amp = 1 << (top - int(rng.integers(0, 6)))
        unit = m.cmul(UNITS[int(rng.integers(4))], (amp, 0))
        for a in range(m.NUM_ANT):
            H[a][l] = m.cmul(m.cmul(unit, ant_units[a]), (HADAMARD[a][column], 0))
    return H


def times_j(value):
    return -value[1], value[0]


# ROW-FORM REFERENCE


def square16(x):
    return min(m.DMAX, x * x >> 16)


def nearest_amp(x, r, side):
    # Closest amplitude, a tie going to the lower one
    if r == 0:
        return side - 1 if x > 0 else 1 - side
    return min(range(1 - side, side, 2), key=lambda amp: (abs(x - r * amp), amp))


def row_rest(qr, u, t, row, first):
    """u_row - sum over j >= first of R[row][j] t_j."""
    re, im = u[row]
    for j in range(first, qr.layers):
        (a, b), (c, d) = qr.R[row][j], t[j]
        re -= a * c - b * d
        im -= a * d + b * c
    return re, im


def rho_by_rows(qr, u, t, q):
    return [q[k] + sum(square16(g[0]) + square16(g[1]) for g in (row_rest(qr, u, t, row, k) for row in range(k)))
            for k in range(qr.layers)]


def babai_by_rows(qr, u, qm):
    """t, Q and rho of one order, every residual formed afresh from its own row."""
    side = 1 << (qm // 2)
    size = qr.layers
    t = [None] * size
    q = [0] * (size + 1)
    for k in range(size - 1, -1, -1):
        f = row_rest(qr, u, t, k, k + 1)
        r = qr.R[k][k][0]
        t[k] = (nearest_amp(f[0], r, side), nearest_amp(f[1], r, side))
        di = min(m.DMAX, square16(f[0] - r * t[k][0]) + square16(f[1] - r * t[k][1]))
        q[k] = min(m.DMAX, q[k + 1] + di)
    return t, q[:size], rho_by_rows(qr, u, t, q[:size])


def residuals_of(H, layers, qm, pilot, order):
    qr = m.qr_group(H, layers, m.ORDER_NATURAL, fixed_order=list(order))
    return o.pilot_residuals(qr, o.pilot_products(H, layers, qr.sh, pilot), qm)


# DIRECTED


@pytest.mark.parametrize("qm", QMS)
def test_single_layer_has_one_order(qm):
    rng = np.random.default_rng(20 + qm)
    for _ in range(20):
        H = int_channel(rng, 1)
        pilot = int_pilot(rng)
        scores = o.order_scores(H, 1, qm, pilot)
        assert [order for order, _ in scores] == [(0,)]
        assert o.min_residual_order(H, 1, qm, pilot) == [0]


def test_single_layer_score_by_hand():
    # Hn = 2^15 on antenna 0, R = 2^15, M = 2^18, so u = 2 yp
    H = on_antennas([{0: (1 << 14, 0)}])
    pilot = [(20000, -3000), (5, 5), (-7, 9), None]
    qr = m.qr_group(H, 1, m.ORDER_NATURAL)
    assert (qr.sh, qr.R[0][0], qr.diag_recip[0]) == (1, (1 << 15, 0), 1 << 18)
    # 16-QAM: u = (40000, -6000) slices to (1, -1)
    expected = ((40000 - 32768) ** 2 >> 16) + ((-6000 + 32768) ** 2 >> 16)
    assert expected == 798 + 10933
    assert o.order_scores(H, 1, 4, pilot) == [((0,), expected)]
    assert residuals_of(H, 1, 4, pilot, (0,))[2:] == ([expected], [expected])


def test_single_layer_rounding_by_hand():
    # Hn = 3 2^14 with sh = 2 and M = 2^33 // 49152 = 174762, so u = 78643.70 in both parts rounds up
    H = on_antennas([{0: (12288, 0)}])
    pilot = [(19661, 19661), (0, 0), (0, 0), (0, 0)]
    qr = m.qr_group(H, 1, m.ORDER_NATURAL)
    assert (qr.sh, qr.R[0][0], qr.diag_recip[0]) == (2, (49152, 0), 174762)
    products = o.pilot_products(H, 1, qr.sh, pilot)
    assert products == [(49152 * 19661, 49152 * 19661)]
    u, t, q, rho = o.pilot_residuals(qr, products, 2)
    assert u == [(78644, 78644)]
    assert t == [(1, 1)]
    assert q == rho == [2 * ((78644 - 49152) ** 2 >> 16)]


def test_two_layers_diagonal_by_hand():
    # R = diag(2^15, 2^14) and u_l = 2 yp[l]. With R diagonal the row left at level 0
    # keeps g = u, so S(pi) = d[pi[0]] + 2 d[pi[1]] + e[pi[0]] with e = |u|^2
    H = on_antennas([{0: (1 << 14, 0)}, {1: (1 << 13, 0)}])
    pilot = [(16384, 16384), (1000, -1000), (0, 0), (0, 0)]
    d0 = 0
    d1 = ((2000 - 16384) ** 2 >> 16) + ((-2000 + 16384) ** 2 >> 16)
    e0 = 2 * (32768 ** 2 >> 16)
    e1 = 2 * (2000 ** 2 >> 16)
    assert (d1, e0, e1) == (6314, 32768, 122)
    assert o.order_scores(H, 2, 2, pilot) == [((0, 1), 45396), ((1, 0), 6436)]
    assert residuals_of(H, 2, 2, pilot, (0, 1))[2:] == ([d0 + d1, d1], [d0 + d1, d1 + e0])
    assert residuals_of(H, 2, 2, pilot, (1, 0))[2:] == ([d0 + d1, d0], [d0 + d1, d0 + e1])
    assert o.min_residual_order(H, 2, 2, pilot) == [1, 0]
    assert m.qr_group(H, 2, m.ORDER_MIN_RESIDUAL, qm=2, pilot=pilot).order == [1, 0]


def test_undecided_row_changes_the_choice():
    # R = diag(2^15, 2^15) with sh = 2, so u_l = 4 yp[l]: u0 = 0 and u1 = (3 r, 3 r).
    # Q alone prefers (1, 0), 6 2^15 against 9 2^15, but the rows left undecided
    # add e1 = 9 2^15 to (1, 0) and nothing to (0, 1)
    H = on_antennas([{0: (1 << 13, 0)}, {1: (1 << 13, 0)}])
    pilot = [(0, 0), (24576, 24576), (0, 0), (0, 0)]
    d0 = 2 * ((1 << 15) ** 2 >> 16)
    d1 = 2 * ((3 * (1 << 15) - (1 << 15)) ** 2 >> 16)
    e1 = 2 * ((3 * (1 << 15)) ** 2 >> 16)
    assert (d0, d1, e1) == (1 << 15, 1 << 17, 9 << 15)
    assert d0 + 2 * d1 > d1 + 2 * d0
    assert residuals_of(H, 2, 2, pilot, (0, 1))[1:] == ([(-1, -1), (1, 1)], [d0 + d1, d1], [d0 + d1, d1])
    assert residuals_of(H, 2, 2, pilot, (1, 0))[1:] == ([(1, 1), (-1, -1)], [d0 + d1, d0], [d0 + d1, d0 + e1])
    assert o.order_scores(H, 2, 2, pilot) == [((0, 1), 9 << 15), ((1, 0), 15 << 15)]
    assert o.min_residual_order(H, 2, 2, pilot) == [0, 1]


@pytest.mark.parametrize("qm", QMS)
def test_zero_pilot(qm):
    # u = 0 slices to -1 in both dimensions, DI = 2 (r^2 >> 16). R is diagonal, so
    # every undecided row keeps g = 0 and rho_k = Q_k
    H = on_antennas([{0: (1 << 14, 0)}, {1: (1 << 13, 0)}])
    d0 = 2 * ((1 << 30) >> 16)
    d1 = 2 * ((1 << 28) >> 16)
    expected = [((0, 1), d0 + 2 * d1), ((1, 0), d1 + 2 * d0)]
    for pilot in (None, [(0, 0)] * 4, [None] * 4):
        assert o.order_scores(H, 2, qm, pilot) == expected
        assert residuals_of(H, 2, qm, pilot, (0, 1))[2:] == ([d0 + d1, d1], [d0 + d1, d1])
        assert o.min_residual_order(H, 2, qm, pilot) == [0, 1]


def test_zero_pilot_matches_explicit_zero():
    rng = np.random.default_rng(31)
    for _ in range(30):
        layers = int(rng.integers(1, 5))
        qm = int(rng.choice(QMS))
        H = int_channel(rng, layers)
        assert o.order_scores(H, layers, qm, None) == o.order_scores(H, layers, qm, [(0, 0)] * 4)


def test_exact_tie_goes_to_lowest_index():
    # Layer 0 sits on a lattice point (DI 0, u = (r, r)), layers 1 and 2 at zero pilot
    # (DI 2^15 each, u = 0). R is diagonal, so a layer at level k adds DI to the k + 1
    # residuals from level k down and its untouched |u|^2 to the L - 1 - k above
    H = on_antennas([{0: (1 << 14, 0)}, {1: (1 << 14, 0)}, {2: (1 << 14, 0)}])
    pilot = [(16384, 16384), (0, 0), (0, 0), (0, 0)]
    di = (0, 1 << 15, 1 << 15)
    untouched = (1 << 15, 0, 0)
    scores = o.order_scores(H, 3, 2, pilot)
    assert [order for order, _ in scores] == list(permutations(range(3)))
    for order, score in scores:
        assert score == sum((k + 1) * di[layer] + (2 - k) * untouched[layer] for k, layer in enumerate(order))
    assert [score >> 15 for _, score in scores] == [7, 7, 5, 3, 5, 3]
    # (1, 2, 0) and (2, 1, 0) tie at 3 * 2^15
    assert sorted(score for _, score in scores)[:2] == [3 << 15, 3 << 15]
    assert o.min_residual_order(H, 3, 2, pilot) == [1, 2, 0]


def test_all_orders_tie_on_symmetric_channel():
    H = on_antennas([{a: (1 << 13, 0)} for a in range(4)])
    scores = o.order_scores(H, 4, 6, None)
    assert len({score for _, score in scores}) == 1
    assert o.min_residual_order(H, 4, 6, None) == [0, 1, 2, 3]


def test_saturated_residuals_tie():
    # A weak channel against a full-scale pilot saturates every Q_k and every part of
    # every undecided row, so rho_k = (2k + 1) DMAX and all orders tie at L^2 DMAX.
    # Seed 35 draws channels for which u saturates in every order
    rng = np.random.default_rng(35)
    pilot = [(32767, -32768), (-32768, 32767), (32767, 32767), (-32768, -32768)]
    for layers in range(1, 5):
        H = int_channel(rng, layers, top=3)
        H[0][0] = (3, -3)
        for qm in QMS:
            for order in permutations(range(layers)):
                _, _, q, rho = residuals_of(H, layers, qm, pilot, order)
                assert q == [m.DMAX] * layers
                assert rho == [(2 * k + 1) * m.DMAX for k in range(layers)]
            assert all(score == layers * layers * m.DMAX for _, score in o.order_scores(H, layers, qm, pilot))
            assert o.min_residual_order(H, layers, qm, pilot) == list(range(layers))


def test_equal_columns_by_hand():
    # Layers 0 and 1 are one column on antenna 0 and layer 2 is on antenna 1, with a zero pilot and QPSK.
    # u = 0. The first copy at level a has R[a][b] = 2^15 to the later copy at level b, whose
    # row is zero and slices to (-1, -1) at no cost, so row a sees (2^15, 2^15) from level b
    # on and slices to (1, 1) at no cost. Layer 2 slices to (-1, -1) for 2^15.
    H = on_antennas([{0: (1 << 14, 0)}, {0: (1 << 14, 0)}, {1: (1 << 14, 0)}])
    scores = o.order_scores(H, 3, 2, None)
    rho = {(0, 1, 2): [1 << 15, 1 << 16, 1 << 15], (0, 2, 1): [1 << 15, 1 << 16, 1 << 15],
           (2, 0, 1): [1 << 15, 0, 1 << 15]}
    q = {(0, 1, 2): [1 << 15] * 3, (0, 2, 1): [1 << 15, 1 << 15, 0], (2, 0, 1): [1 << 15, 0, 0]}
    for order in list(rho):
        mirror = tuple(1 - layer if layer < 2 else layer for layer in order)
        rho[mirror], q[mirror] = rho[order], q[order]
    for order, score in scores:
        assert residuals_of(H, 3, 2, None, order)[2:] == (q[order], rho[order])
        assert score == sum(rho[order])
    assert [score for _, score in scores] == [1 << 17] * 4 + [1 << 16] * 2
    assert o.min_residual_order(H, 3, 2, None) == [2, 0, 1]
    for order, _ in scores:
        qr = m.qr_group(H, 3, m.ORDER_NATURAL, fixed_order=list(order))
        zero_level = max(order.index(0), order.index(1))
        assert qr.zdiag == [k == zero_level for k in range(3)]


@pytest.mark.parametrize("layers", [2, 3, 4])
def test_equal_columns_random(layers):
    rng = np.random.default_rng(40 + layers)
    for _ in range(25):
        qm = int(rng.choice(QMS))
        H = random_channel(rng, layers, qm, float(2.0 ** rng.uniform(6, 13.3)))
        source, target = (int(v) for v in rng.choice(layers, 2, replace=False))
        for a in range(m.NUM_ANT):
            H[a][target] = H[a][source]
        pilot = int_pilot(rng)
        scores = o.order_scores(H, layers, qm, pilot)
        table = dict(scores)

        # Swapping the two equal layers changes nothing
        swap = {source: target, target: source}
        for order, score in scores:
            assert table[tuple(swap.get(layer, layer) for layer in order)] == score

        # The later copy has a zero diagonal, whose level adds nothing to Q
        qr_nat = m.qr_group(H, layers, m.ORDER_NATURAL)
        products = o.pilot_products(H, layers, qr_nat.sh, pilot)
        side = 1 << (qm // 2)
        for order, score in scores:
            qr = m.qr_group(H, layers, m.ORDER_NATURAL, fixed_order=list(order))
            u, t, q, rho = o.pilot_residuals(qr, products, qm)
            assert sum(rho) == score
            later = max(order.index(source), order.index(target))
            assert qr.zdiag == [k == later for k in range(layers)], (order, qr.D)
            above = q[later + 1] if later + 1 < layers else 0
            assert u[later] == (0, 0) and q[later] == above and t[later] == (-(side - 1), -(side - 1))
            assert all(row_rest(qr, u, t, later, k) == (0, 0) for k in range(later + 1, layers))
            assert (t, q, rho) == babai_by_rows(qr, u, qm)
        assert o.min_residual_order(H, layers, qm, pilot) == list(min(scores, key=lambda s: s[1])[0])


# PROPERTIES


@pytest.mark.parametrize("layers", [1, 2, 3, 4])
def test_choice_is_the_minimum(layers):
    rng = np.random.default_rng(50 + layers)
    for trial in range(40):
        qm = QMS[trial % 4]
        if trial % 2:
            H, _, pilot, _, _ = random_re(rng, layers, qm, float(rng.choice([10, 20, 30])))
        else:
            H = int_channel(rng, layers)
            pilot = int_pilot(rng)
        scores = o.order_scores(H, layers, qm, pilot)
        assert [order for order, _ in scores] == list(permutations(range(layers)))
        assert len(scores) == factorial(layers)
        best = min(score for _, score in scores)
        lowest = [index for index, (_, score) in enumerate(scores) if score == best][0]
        chosen = o.min_residual_order(H, layers, qm, pilot)
        assert chosen == list(scores[lowest][0])
        assert all(0 <= score <= layers * layers * m.DMAX < (1 << 37) for _, score in scores)

        # QR in MR mode gives the same rows as that order fixed
        qr = m.qr_group(H, layers, m.ORDER_MIN_RESIDUAL, qm=qm, pilot=pilot)
        fixed = m.qr_group(H, layers, m.ORDER_NATURAL, fixed_order=chosen)
        assert qr == fixed


@pytest.mark.parametrize("layers", [1, 2, 3, 4])
def test_residuals_match_row_form(layers):
    rng = np.random.default_rng(55 + layers)
    kinds = ("int", "received", "tiny", "equal")
    for trial in range(48):
        qm = QMS[trial % 4]
        kind = kinds[(trial // 4) % 4]
        if kind == "received":
            H, _, pilot, _, _ = random_re(rng, layers, qm, float(rng.choice([10, 20, 30])))
        else:
            H = int_channel(rng, layers, top=7 if kind == "tiny" else (1 << 15) - 1)
            pilot = int_pilot(rng)
            if kind == "equal" and layers > 1:
                for a in range(m.NUM_ANT):
                    H[a][1] = H[a][0]
        table = dict(o.order_scores(H, layers, qm, pilot))
        for order in permutations(range(layers)):
            qr = m.qr_group(H, layers, m.ORDER_NATURAL, fixed_order=list(order))
            u, t, q, rho = o.pilot_residuals(qr, o.pilot_products(H, layers, qr.sh, pilot), qm)
            assert (t, q, rho) == babai_by_rows(qr, u, qm), (order, H, pilot)
            assert rho[0] == q[0]
            assert all(rho[k] >= q[k] for k in range(layers))
            assert table[order] == sum(rho)


def test_layer_relabel_invariance():
    # Order pi of H[:, sigma] is order sigma(pi) of H
    rng = np.random.default_rng(60)
    for _ in range(30):
        layers = int(rng.integers(2, 5))
        qm = int(rng.choice(QMS))
        H = int_channel(rng, layers)
        pilot = int_pilot(rng)
        sigma = [int(v) for v in rng.permutation(layers)]
        relabeled = [[H[a][sigma[l]] for l in range(layers)] for a in range(m.NUM_ANT)]
        table = dict(o.order_scores(H, layers, qm, pilot))
        for order, score in o.order_scores(relabeled, layers, qm, pilot):
            assert table[tuple(sigma[layer] for layer in order)] == score


def test_antenna_permutation_invariance():
    rng = np.random.default_rng(61)
    for _ in range(30):
        layers = int(rng.integers(1, 5))
        qm = int(rng.choice(QMS))
        H = int_channel(rng, layers)
        pilot = int_pilot(rng)
        perm = [int(v) for v in rng.permutation(m.NUM_ANT)]
        assert (o.order_scores([H[a] for a in perm], layers, qm, [pilot[a] for a in perm])
                == o.order_scores(H, layers, qm, pilot))


def test_common_phase_invariance():
    # j H and j yp leave G and z exactly as they were
    rng = np.random.default_rng(62)
    for _ in range(30):
        layers = int(rng.integers(1, 5))
        qm = int(rng.choice(QMS))
        H = int_channel(rng, layers)
        pilot = int_pilot(rng)
        expected = o.order_scores(H, layers, qm, pilot)
        for turns in (1, 2, 3):
            h_turned, p_turned = H, pilot
            for _ in range(turns):
                h_turned = [[times_j(v) for v in row] for row in h_turned]
                p_turned = [times_j(v) for v in p_turned]
            assert o.order_scores(h_turned, layers, qm, p_turned) == expected


def test_double_scale_invariance():
    # 2 H lowers sh by one, so Hn is unchanged and 2 yp keeps z 2^sh
    rng = np.random.default_rng(63)
    for _ in range(30):
        layers = int(rng.integers(1, 5))
        qm = int(rng.choice(QMS))
        H = int_channel(rng, layers, top=(1 << 14) - 1)
        pilot = int_pilot(rng, top=(1 << 14) - 1)
        doubled = [[(2 * re, 2 * im) for re, im in row] for row in H]
        if all(v == (0, 0) for row in H for v in row):
            continue
        assert m.qr_group(doubled, layers, 0).sh == m.qr_group(H, layers, 0).sh - 1
        assert (o.order_scores(doubled, layers, qm, [(2 * re, 2 * im) for re, im in pilot])
                == o.order_scores(H, layers, qm, pilot))


def test_rows_depend_on_prefix_only():
    rng = np.random.default_rng(64)
    for _ in range(5):
        H = int_channel(rng, 4)
        rows = {}
        for order in permutations(range(4)):
            qr = m.qr_group(H, 4, m.ORDER_NATURAL, fixed_order=list(order))
            for k in range(4):
                row = (qr.R[k][k], qr.zdiag[k], qr.diag_recip[k], tuple(qr.W[k]),
                       tuple(sorted((order[j], qr.R[k][j]) for j in range(k + 1, 4))))
                assert rows.setdefault(order[:k + 1], row) == row
        assert len(rows) == 4 + 12 + 24 + 24


def test_forward_substitution_against_float():
    # u solves R^H u = z 2^sh up to the rounding of each step
    rng = np.random.default_rng(65)
    checked = 0
    for _ in range(60):
        layers = int(rng.integers(1, 5))
        H = int_channel(rng, layers)
        pilot = int_pilot(rng)
        for order in list(permutations(range(layers)))[:6]:
            qr = m.qr_group(H, layers, m.ORDER_NATURAL, fixed_order=list(order))
            if any(qr.zdiag):
                continue
            products = o.pilot_products(H, layers, qr.sh, pilot)
            u, _, _, _ = o.pilot_residuals(qr, products, 2)
            if any(abs(part) >= (1 << 25) - 1 for value in u for part in value):
                continue
            r = np.array([[complex(*v) for v in row] for row in qr.R])
            rhs = np.array([complex(*products[layer]) * 2.0 ** qr.sh for layer in order])
            exact = np.linalg.solve(r.conj().T, rhs)
            got = np.array([complex(*v) for v in u])
            tolerance = 4 + np.abs(exact).max() * np.linalg.cond(r) * 2.0 ** -14
            assert np.abs(got - exact).max() <= tolerance
            checked += 1
    assert checked >= 100


# FIRST DESCENT


def test_natural_score_equals_first_descent_when_exact():
    # With orthogonal columns of power-of-two norm every W entry and M_k is exact,
    # so rotation's yh equals u, its first descent gives t and Q, and the rows of R
    # against yh give the score
    rng = np.random.default_rng(70)
    for trial in range(80):
        layers = 1 + trial % 4
        qm = QMS[(trial // 4) % 4]
        H = hadamard_channel(rng, layers)
        pilot = int_pilot(rng)
        qr = m.qr_group(H, layers, m.ORDER_NATURAL)
        assert not any(qr.zdiag)
        assert all(r[0] & (r[0] - 1) == 0 for r in (qr.R[k][k] for k in range(layers)))
        rot = m.rotate(qr, pilot, 0x0001, qm, 3, 127)
        products = o.pilot_products(H, layers, qr.sh, pilot)
        u, t, q, rho = o.pilot_residuals(qr, products, qm)
        assert rot.yh == u
        assert rot.babai == t
        assert rot.ped == q
        expected = rho_by_rows(qr, rot.yh, rot.babai, rot.ped)
        assert rho == expected
        assert o.order_scores(H, layers, qm, pilot)[0] == (tuple(range(layers)), sum(expected))


def test_residuals_walk_the_first_descent():
    # With u in place of yh the model's own first descent gives the same Q_k, and its
    # centers with the undecided levels at amplitude 0 give the rows left in rho_k
    rng = np.random.default_rng(71)
    for _ in range(60):
        layers = int(rng.integers(1, 5))
        qm = int(rng.choice(QMS))
        side = 1 << (qm // 2)
        H = int_channel(rng, layers)
        pilot = int_pilot(rng)
        for order in permutations(range(layers)):
            qr = m.qr_group(H, layers, m.ORDER_NATURAL, fixed_order=list(order))
            u, t, q, rho = o.pilot_residuals(qr, o.pilot_products(H, layers, qr.sh, pilot), qm)
            syms = [(0, 0)] * layers
            ped = 0
            for k in range(layers - 1, -1, -1):
                e = m._center(qr, u, syms, k)
                r = qr.R[k][k][0]
                syms[k] = (m.slice_amp(e[0], r, side), m.slice_amp(e[1], r, side))
                ped = min(m.DMAX, ped + m.increment(e, r, *syms[k]))
                assert ped == q[k]
                rest = [m._center(qr, u, syms, row) for row in range(k)]
                assert rho[k] == ped + sum(m.dist1(g[0], 0, 0) + m.dist1(g[1], 0, 0) for g in rest)
            assert syms == t


# NODE COUNT


def test_node_count_by_order(record_property):
    # 4 layers, 64-QAM, 20 dB, unlimited, RADIUS 1, F = 3, CLIP = 127, groups of four REs
    rng = np.random.default_rng(80)
    layers, qm, group, groups = 4, 6, 4, 50
    names = {m.ORDER_NATURAL: "natural", m.ORDER_SORTED: "sorted", m.ORDER_MIN_RESIDUAL: "min_residual"}
    nodes = {mode: [] for mode in names}
    for _ in range(groups):
        H = random_channel(rng, layers, qm)
        res = [random_re(rng, layers, qm, 20, H=H) for _ in range(group)]
        pilot = res[0][2]
        for mode in names:
            qr = m.qr_group(H, layers, mode, qm=qm, pilot=pilot)
            if mode == m.ORDER_MIN_RESIDUAL:
                assert qr.order == o.min_residual_order(H, layers, qm, pilot)
            cfg = m.Config(layers, qm, mode, m.RADIUS_FIXED, 3, 127)
            for _, _, y, nv, _ in res:
                det = m.detect(H, y, nv, cfg, qr=qr)
                assert det.res.ending == "done"
                assert det.res.nodes >= layers
                nodes[mode].append(det.res.nodes)
    for mode, name in names.items():
        assert len(nodes[mode]) == groups * group
        record_property(f"mean_nodes_{name}", f"{np.mean(nodes[mode]):.1f}")
        record_property(f"median_nodes_{name}", f"{np.median(nodes[mode]):.1f}")
