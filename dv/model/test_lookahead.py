import math
import os
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hsd_lookahead as la  # noqa: E402
import hsd_model as m  # noqa: E402
import soft_model as s  # noqa: E402
from hsd_channel import random_channel, random_re  # noqa: E402

FRAC = 3
AGREEMENT_MIN = 0.99


def _prepare(H, y, nv, layers, qm, la_bytes, frac_a=FRAC, order_mode=m.ORDER_NATURAL):
    qr = m.qr_group(H, layers, order_mode)
    rot = m.rotate(qr, y, nv, qm, FRAC, 127)
    levels = s.to_levels(qr, list(la_bytes), qm)
    costs = [s.apriori_cost(v, qr, rot, frac_a) for v in levels]
    prefer = [s.preferred_bit(v) for v in levels]
    return qr, rot, levels, costs, prefer


def _float_path(qr, rot, qm, levels, frac_a, costs, prefer):
    tables = s.cost_tables(costs, prefer, qm, qr.layers)
    return [tuple(sym) for sym in s.lookahead_path(qr, rot, qm, levels, frac_a, tables, "variance")]


def _random_case(rng, layers, qm, snr, mi=0.5, order_mode=m.ORDER_NATURAL, H=None):
    H, symbols, y, nv, _ = random_re(rng, layers, qm, snr, H=H)
    bits = [b for t, u in symbols for b in m.symbol_bits(qm, t, u)]
    la_bytes = s.apriori_llrs(rng, bits, mi, FRAC) if mi > 0 else [0] * len(bits)
    return symbols, _prepare(H, y, nv, layers, qm, la_bytes, order_mode=order_mode)


# TABLES


def test_tables_match_generator():
    tanh, sech2 = la.generate_tables()
    assert la.TANH_TABLE == tanh
    assert la.SECH2_TABLE == sech2
    assert len(tanh) == len(sech2) == la.INDEX_MAX + 1

    # No entry lies near a rounding boundary, so any careful evaluation gives the same table
    for index in range(la.INDEX_MAX + 1):
        x = index / 16.0
        for value in (math.tanh(x) * 65536, 65536 / math.cosh(x) ** 2):
            assert abs(value - math.floor(value) - 0.5) > 1e-6


def test_bit_moments_index_and_sign():
    assert la.bit_moments(-128, 3) == la.bit_moments(-127, 3)
    assert la.bit_moments(0, 0) == (0, 1 << 16)
    for frac_a in range(4):
        step = 1 << frac_a
        assert la.bit_moments(step, frac_a) == la.bit_moments(8, 3)
        tau, rho = la.bit_moments(-5, frac_a)
        assert (tau, rho) == (-la.bit_moments(5, frac_a)[0], la.bit_moments(5, frac_a)[1])
    assert la.bit_moments(127, 0) == (1 << 16, 0)


# MOMENTS


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_certain_bits_give_the_gray_amplitude(qm):
    # With tau = +-1 and rho = 0 the mean is exactly the labelled amplitude of the constellation table
    half = qm // 2
    one = 1 << 16
    for index, amp in enumerate(m.AMP_TABLE[qm]):
        bits = [(index >> (half - 1 - i)) & 1 for i in range(half)]
        taus = [-one if b else one for b in bits]
        mean, variance = la.dimension_moments(taus, [0] * half)
        assert mean == amp * one
        assert variance == 0


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_zero_apriori_moments_are_the_constellation_energy(qm):
    mean, variance = la.level_moments([0] * qm, FRAC, qm)
    assert mean == (0, 0)
    assert variance == m.NORM[qm] << 16


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_moments_against_enumeration(qm):
    # Enumeration over the amplitudes with exact tanh, independent of the recursion and of the tables
    rng = np.random.default_rng(qm)
    amps = m.amplitudes(qm)
    worst_mean = worst_var = 0.0
    for _ in range(400):
        bytes_ = [int(v) for v in rng.integers(-128, 128, qm)]
        frac_a = int(rng.integers(0, 4))
        mean, variance = la.level_moments(bytes_, frac_a, qm)
        natural = [max(-127, v) / (1 << frac_a) for v in bytes_]
        ref_mean = []
        ref_var = 0.0
        for dim in (0, 1):
            prob = np.ones(len(amps))
            for q in range(dim, qm, 2):
                p_one = 1.0 / (1.0 + math.exp(natural[q]))
                zero, one = m.BIT_POSITIONS[qm][q]
                prob[zero] *= 1 - p_one
                prob[one] *= p_one
            first = float((prob * np.array(amps)).sum())
            ref_mean.append(first)
            ref_var += float((prob * np.array(amps) ** 2).sum()) - first * first
        for part, ref in zip(mean, ref_mean):
            worst_mean = max(worst_mean, abs(part / 65536 - ref))
        worst_var = max(worst_var, abs(variance / 65536 - max(ref_var, la.VARIANCE_MIN / 65536)))

    # Bounds from the table rounding (2^-17 per entry), the clamp of the index at 15.875 and the Q16 steps
    assert worst_mean < 2 ** -11, worst_mean
    assert worst_var < 2 ** -7, worst_var


def test_qpsk_moments_are_the_table_entries():
    for value in (-128, -40, -1, 0, 3, 77, 127):
        tau, rho = la.bit_moments(value, 2)
        assert la.dimension_moments([tau], [rho]) == (tau, rho)


def test_prior_weight_against_exact_division():
    rng = np.random.default_rng(7)
    for _ in range(3000):
        variance = int(rng.integers(la.VARIANCE_MIN, 450 << 16))
        nv_m = int(rng.integers(0, 4096))
        nv_e = int(rng.integers(0, 16))
        sh = int(rng.integers(0, 16))
        weight = la.prior_weight(variance, nv_m, nv_e, sh)
        exact = Fraction(max(1, nv_m) << (nv_e + 2 * sh + 16), variance)
        if exact >= la.WEIGHT_MAX:
            assert weight == la.WEIGHT_MAX
        else:
            # The reciprocal is low by less than one part in 2^17, and the shift rounds by half a unit
            assert exact * (1 - Fraction(1, 1 << 17)) - 1 <= weight <= exact + 1


# AGREEMENT WITH THE FLOATING-POINT DESCENT


def test_agreement_on_the_study_draw():
    # The first 500 REs of the accuracy measurement's draw, 4 layers, 64-QAM, 20 dB, a priori at 0.5 bits
    import soft_study
    from budget_study import draw

    res = draw(1, 4, 6, 20, 84)[:500]
    prior = soft_study.apriori(1, res, soft_study.MI_A)
    agree = 0
    for (H, y, nv, _, pilot), la_bytes in zip(res, prior):
        qr, rot, levels, costs, prefer = soft_study.setup(H, y, nv, pilot, 6, la_bytes)
        path = la.lookahead_path(qr, rot, 6, levels, soft_study.FRAC_A, costs, prefer)
        agree += path == _float_path(qr, rot, 6, levels, soft_study.FRAC_A, costs, prefer)
    assert agree / len(res) >= AGREEMENT_MIN, agree


@pytest.mark.parametrize("layers,qm,snr,order_mode", [
    (4, 2, 5, m.ORDER_NATURAL), (4, 4, 10, m.ORDER_SORTED), (4, 8, 25, m.ORDER_NATURAL),
    (3, 6, 20, m.ORDER_SORTED), (2, 8, 30, m.ORDER_NATURAL), (1, 6, 15, m.ORDER_NATURAL)])
def test_agreement_on_random_res(layers, qm, snr, order_mode):
    rng = np.random.default_rng(100 * layers + qm)
    count = 150
    agree = 0
    for _ in range(count):
        _, (qr, rot, levels, costs, prefer) = _random_case(rng, layers, qm, snr, order_mode=order_mode)
        path = la.lookahead_path(qr, rot, qm, levels, FRAC, costs, prefer)
        agree += path == _float_path(qr, rot, qm, levels, FRAC, costs, prefer)
    assert agree / count >= AGREEMENT_MIN, agree


# WIDTHS


def _extreme_channel(rng, layers, kind):
    if kind == 0:
        return [[(int(rng.choice([-32768, 32767])), int(rng.choice([-32768, 32767]))) for _ in range(layers)]
                for _ in range(m.NUM_ANT)]
    if kind == 1:
        return [[(int(rng.integers(-1, 2)), int(rng.integers(-1, 2))) for _ in range(layers)]
                for _ in range(m.NUM_ANT)]
    if kind == 2:
        column = [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))) for _ in range(m.NUM_ANT)]
        return [[column[a]] * layers for a in range(m.NUM_ANT)]
    return [[(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))) for _ in range(layers)]
            for _ in range(m.NUM_ANT)]


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_widths_on_extreme_inputs(qm):
    # Full-scale, tiny and rank-one channels, full-scale received vectors, the smallest and largest noise
    # fields and saturated a priori bytes; every exact quantity is checked against its width as it is formed
    rng = np.random.default_rng(qm + 40)
    record = la.WidthRecord()
    for layers in (1, 2, 3, 4):
        for trial in range(48):
            H = _extreme_channel(rng, layers, trial % 4)
            y = [(int(rng.choice([-32768, 32767, 0])), int(rng.choice([-32768, 32767, 0]))) for _ in range(m.NUM_ANT)]
            nv = int(rng.choice([0, 1, 0xFFFF, 0xF001, 0x0FFF]))
            nbits = layers * qm
            if trial % 3 == 0:
                la_bytes = [int(rng.choice([-128, 127])) for _ in range(nbits)]
            elif trial % 3 == 1:
                la_bytes = [0] * nbits
            else:
                la_bytes = [int(v) for v in rng.integers(-128, 128, nbits)]
            for frac_a in (0, 3):
                qr, rot, levels, costs, prefer = _prepare(H, y, nv, layers, qm, la_bytes, frac_a)
                la.lookahead(qr, rot, qm, levels, frac_a, costs, prefer, record)

    # The saturations of Ra and ya never act, and the prior weight reaches its ceiling
    assert record.peak["rtilde"] < 1 << (la.RTILDE_WIDTH - 1)
    assert record.peak["ytilde"] < 1 << (la.YTILDE_WIDTH - 1)
    assert record.peak["weight"] == la.WEIGHT_MAX
    assert record.peak["delta"] >= 1 << 40


def test_widths_on_random_res():
    rng = np.random.default_rng(3)
    record = la.WidthRecord()
    for qm in (2, 4, 6, 8):
        for snr in (-5, 10, 40):
            for _ in range(20):
                _, (qr, rot, levels, costs, prefer) = _random_case(rng, 4, qm, snr, mi=0.9)
                out = la.lookahead(qr, rot, qm, levels, FRAC, costs, prefer, record)
                values = [v for pair in out.means for v in pair] + out.variances + out.weights
                values += [v for v in out.alpha if v is not None]
                values += [v for pair in out.beta if pair is not None for v in pair]
                assert all(type(v) is int for v in values)
    assert set(la.WIDTHS) <= set(record.peak)


# OUTPUTS


@pytest.mark.parametrize("layers,qm", [(4, 4), (2, 8), (1, 6), (3, 2)])
def test_outputs_continue_the_engine_metric(layers, qm):
    # Leaf, centers and partial distances against the model's own leaf rule, centers and path metric
    rng = np.random.default_rng(layers * 10 + qm)
    amps = m.amplitudes(qm)
    for _ in range(60):
        _, (qr, rot, levels, costs, prefer) = _random_case(rng, layers, qm, 15)
        out = la.lookahead(qr, rot, qm, levels, FRAC, costs, prefer)
        tables = s.cost_tables(costs, prefer, qm, layers)
        for k in range(layers):
            assert out.centers[k] == m._center(qr, rot.yh, out.path, k)
        leaf = s._leaf_choice(out.centers[0], qr.R[0][0][0], amps, tables[0][0], tables[1][0])[0]
        assert out.path[0] == leaf
        assert out.peds[0] == s.path_metric(qr, rot, out.path, tables, qm)
        for k in range(1, layers):
            above = out.peds[k + 1] if k + 1 < layers else 0
            t, u = out.path[k]
            step = m.increment(out.centers[k], qr.R[k][k][0], t, u)
            assert out.peds[k] == min(m.DMAX, above + step + tables[0][k][amps.index(t)] + tables[1][k][amps.index(u)])


def test_single_layer_is_the_leaf_on_yh():
    rng = np.random.default_rng(11)
    for qm in (2, 4, 6, 8):
        for _ in range(30):
            _, (qr, rot, levels, costs, prefer) = _random_case(rng, 1, qm, 10)
            tables = s.cost_tables(costs, prefer, qm, 1)
            leaf = s._leaf_choice(rot.yh[0], qr.R[0][0][0], m.amplitudes(qm), tables[0][0], tables[1][0])[0]
            assert la.lookahead_path(qr, rot, qm, levels, FRAC, costs, prefer) == [leaf]


# SPECIAL CASES


def test_zero_apriori_is_an_mmse_descent():
    # The floating-point descent with zero a priori, which is not the first descent on every RE. The one RE of
    # this draw that differs from the floating-point path has its center 0.0007 steps from a slice threshold.
    rng = np.random.default_rng(21)
    count = 200
    agree = differ = 0
    for _ in range(count):
        _, (qr, rot, levels, costs, prefer) = _random_case(rng, 4, 6, 20, mi=0)
        path = la.lookahead_path(qr, rot, 6, levels, FRAC, costs, prefer)
        assert all(c == 0 for c in costs)
        agree += path == _float_path(qr, rot, 6, levels, FRAC, costs, prefer)
        differ += path != [tuple(sym) for sym in rot.babai]
    assert agree / count >= AGREEMENT_MIN, agree
    assert differ > 0


def test_zero_diagonal_levels():
    rng = np.random.default_rng(31)
    record = la.WidthRecord()
    agree = 0
    count = 0
    for layers, qm in ((4, 6), (3, 4), (2, 8), (4, 2)):
        for _ in range(50):
            H = random_channel(rng, layers, qm)
            for a in range(m.NUM_ANT):
                H[a][layers - 1] = H[a][0]
            _, (qr, rot, levels, costs, prefer) = _random_case(rng, layers, qm, 20, order_mode=m.ORDER_SORTED, H=H)
            assert any(qr.zdiag)
            out = la.lookahead(qr, rot, qm, levels, FRAC, costs, prefer, record)
            agree += out.path == _float_path(qr, rot, qm, levels, FRAC, costs, prefer)
            count += 1
    assert agree / count >= 0.95, agree


def test_certain_symbols_follow_their_prior():
    # Saturated a priori bytes that agree with the sent bits: every level's variance is at its floor and the
    # path is the sent point
    rng = np.random.default_rng(41)
    for layers, qm in ((4, 8), (2, 4), (3, 2)):
        for _ in range(40):
            H, symbols, y, nv, _ = random_re(rng, layers, qm, 20)
            bits = [b for t, u in symbols for b in m.symbol_bits(qm, t, u)]
            la_bytes = [-127 if b else 127 for b in bits]
            qr, rot, levels, costs, prefer = _prepare(H, y, nv, layers, qm, la_bytes, frac_a=0)
            out = la.lookahead(qr, rot, qm, levels, 0, costs, prefer)
            assert out.variances == [la.VARIANCE_MIN] * layers
            sent = [tuple(symbols[layer]) for layer in qr.order]
            assert out.path == sent


def test_first_path_keeps_the_unlimited_answer():
    rng = np.random.default_rng(51)
    for _ in range(25):
        _, (qr, rot, levels, costs, prefer) = _random_case(rng, 4, 4, 12)
        path = la.lookahead_path(qr, rot, 4, levels, FRAC, costs, prefer)
        plain = s.soft_search(qr, rot, 4, m.RADIUS_NONE, costs, prefer)
        ahead = s.soft_search(qr, rot, 4, m.RADIUS_NONE, costs, prefer, first_path=path)
        assert (ahead.d_ml, ahead.ml_bits, ahead.lam) == (plain.d_ml, plain.ml_bits, plain.lam)
