import math
import os
import sys
from fractions import Fraction
from multiprocessing import Pool

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hsd_lookahead as la  # noqa: E402
import hsd_model as m  # noqa: E402
import soft_model as s  # noqa: E402
from hsd_channel import random_channel, random_re  # noqa: E402

FRAC = 3
AGREEMENT_MIN = 0.99
DRAW_AGREEMENT_MIN = 2010  # of the 2,016 REs of one study draw
DRAW_AGREEMENT_GRAM_MIN = 2014


class Case:
    def __init__(self, H, y, nv, layers, qm, la_bytes, frac_a=FRAC, order_mode=m.ORDER_NATURAL, symbols=None):
        self.H, self.y, self.nv, self.layers, self.qm, self.frac_a = H, y, nv, layers, qm, frac_a
        self.la_bytes = list(la_bytes)
        self.symbols = symbols
        self.qr = m.qr_group(H, layers, order_mode)
        self.rot = m.rotate(self.qr, y, nv, qm, FRAC, 127)
        self.levels, self.costs, self.prefer = m.apriori_inputs(self.qr, self.rot, self.la_bytes, qm, frac_a)
        self.tables = s.cost_tables(self.costs, self.prefer, qm, layers)

    def path(self, record=None):
        extra = {} if record is None else {"record": record}
        return la.lookahead(self.H, self.y, self.nv, self.layers, self.qm, self.qr.order, self.la_bytes,
                            self.frac_a, **extra)

    def float_path(self):
        # The study's estimator on R and yh
        return [tuple(v) for v in s.lookahead_path(self.qr, self.rot, self.qm, self.levels, self.frac_a,
                                                   self.tables, "variance")]

    def gram_path(self):
        # The same estimator on Hn and y, the unit's own inputs
        return s.lookahead_path_gram(self.H, self.y, self.nv, self.qm, self.qr.order, self.levels, self.frac_a,
                                     self.tables)


def _random_case(rng, layers, qm, snr, mi=0.5, order_mode=m.ORDER_NATURAL, H=None):
    H, symbols, y, nv, _ = random_re(rng, layers, qm, snr, H=H)
    bits = [b for t, u in symbols for b in m.symbol_bits(qm, t, u)]
    la_bytes = [int(v) for v in s.apriori_llrs(rng, bits, mi, FRAC)] if mi > 0 else [0] * len(bits)
    return Case(H, y, nv, layers, qm, la_bytes, order_mode=order_mode, symbols=symbols)


def _above(path):
    return [tuple(v) for v in path[1:]]


# TABLES


def test_moment_tables_match_generator():
    tanh, sech2, _ = la.generate_tables()
    assert la.TANH_TABLE == tanh
    assert la.SECH2_TABLE == sech2
    assert len(tanh) == len(sech2) == la.INDEX_MAX + 1

    # No entry lies near a rounding boundary, so any careful evaluation gives the same table
    for index in range(la.INDEX_MAX + 1):
        x = index / 16.0
        for value in (math.tanh(x) * 65536, 65536 / math.cosh(x) ** 2):
            assert abs(value - math.floor(value) - 0.5) > 1e-6


def test_reciprocal_table():
    table = la.RECIP_TABLE
    assert len(table) == 257
    assert table[0] == 1 << 18 and table[256] == 1 << 17
    for index, value in enumerate(table):
        exact = Fraction(1 << 26, 256 + index)
        assert abs(value - exact) <= Fraction(1, 2)
        assert value < 1 << 19
    assert max(table[i] - table[i + 1] for i in range(256)) < 1 << 10


def test_reciprocal_accuracy():
    # Every 17-bit mantissa, then values of every bit length up to the widest pivot
    worst = Fraction(0)
    values = list(range(1 << 16, 1 << 17))
    rng = np.random.default_rng(5)
    for bits in range(1, 42):
        values += [1 << (bits - 1), (1 << bits) - 1]
        values += [int(v) for v in rng.integers(1 << (bits - 1), 1 << bits, 40, dtype=np.uint64)]
    for value in values:
        r, bits = la.recip(value)
        assert bits == value.bit_length()
        assert (1 << 17) <= r <= (1 << 18)
        error = abs(Fraction(r * value, 1 << (17 + bits)) - 1)
        worst = max(worst, error)
    assert worst < Fraction(1, 1 << 15), float(worst)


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


def test_prior_weight_against_exact_division():
    # The table's reciprocal against the exact quotient: within 2^-15 relative plus the rounding of the shift
    rng = np.random.default_rng(7)
    ceiling = 0
    for _ in range(4000):
        variance = int(rng.integers(la.VARIANCE_MIN, 171 << 16))
        nv_m = int(rng.integers(0, 4096))
        nv_e = int(rng.integers(0, 16))
        sh = int(rng.integers(0, 16))
        weight = la.prior_weight(variance, nv_m, nv_e, sh)
        exact = Fraction(max(1, nv_m) << (nv_e + 2 * sh + 16), variance)
        if exact * (1 - Fraction(1, 1 << 15)) >= la.WEIGHT_MAX:
            assert weight == la.WEIGHT_MAX
            ceiling += 1
        elif exact <= la.WEIGHT_MAX:
            assert abs(weight - exact) <= exact / (1 << 15) + 1, (weight, float(exact))
    assert ceiling > 0


# INTAKE


def test_intake_against_its_definition():
    # Bundle against z 2^sh, g m and G_ll + g formed here in exact rationals from Hn and y
    rng = np.random.default_rng(9)
    for layers, qm in ((4, 8), (3, 4), (2, 2), (4, 6)):
        for _ in range(40):
            case = _random_case(rng, layers, qm, int(rng.integers(0, 35)), mi=0.7)
            grp = la.group_record(case.H, layers)
            assert grp.sh == case.qr.sh
            bundle = la.intake(grp, case.y, case.nv, case.la_bytes, FRAC, qm)
            unit = Fraction(1, 1 << la.CHAIN_SHIFT)
            for l in range(layers):
                z = sum(complex(*grp.h[a][l]).conjugate() * complex(*case.y[a]) for a in range(m.NUM_ANT))
                z_scaled = (Fraction(int(z.real)) * (1 << (2 * grp.sh)) * unit,
                            Fraction(int(z.imag)) * (1 << (2 * grp.sh)) * unit)
                for part, exact in zip(bundle.rhs[l], z_scaled):
                    assert math.floor(exact + Fraction(1, 2)) == part
                g = bundle.weights[l]
                for part, mean in zip(bundle.prior[l], bundle.means[l]):
                    assert part == math.floor(Fraction(g * mean, 1 << 16) * unit + Fraction(1, 2))
                diagonal = sum(abs(complex(*grp.h[a][l])) ** 2 for a in range(m.NUM_ANT)) * (1 << (2 * grp.sh))
                assert bundle.loaded[l] == math.floor((Fraction(round(diagonal)) + g) * unit + Fraction(1, 2))
            assert bundle.costs == [m.apriori_cost(v, case.qr, case.rot, FRAC) for v in map(m.read_apriori,
                                                                                              case.la_bytes)]


def test_chain_follows_every_order():
    # One bundle, every order: the path equals the floating-point estimator on Hn and y in that order
    rng = np.random.default_rng(13)
    from itertools import permutations

    agree = count = 0
    for _ in range(20):
        case = _random_case(rng, 4, 4, 12)
        grp = la.group_record(case.H, 4)
        bundle = la.intake(grp, case.y, case.nv, case.la_bytes, FRAC, 4)
        for order in permutations(range(4)):
            path = la.chain(bundle, grp.gram, list(order), 4).path
            levels = [m.read_apriori(case.la_bytes[order[k] * 4 + q]) for k in range(4) for q in range(4)]
            costs = [m.apriori_cost(v, case.qr, case.rot, FRAC) for v in levels]
            prefer = [m.preferred_bit(v) for v in levels]
            tables = s.cost_tables(costs, prefer, 4, 4)
            ref = s.lookahead_path_gram(case.H, case.y, case.nv, 4, list(order), levels, FRAC, tables)
            agree += path[1:] == ref[1:]
            count += 1
    assert agree / count >= AGREEMENT_MIN, (agree, count)


# AGREEMENT WITH THE FLOATING-POINT ESTIMATOR


def _draw_agreement(seed):
    # Paths above the leaf equal to the estimator on R and yh, and to the estimator on Hn and y
    import soft_study
    from budget_study import draw

    res = draw(seed, 4, 6, 20, 84)
    prior = soft_study.apriori(seed, res, soft_study.MI_A)
    agree = agree_gram = 0
    for (H, y, nv, _, pilot), la_bytes in zip(res, prior):
        qr, rot, levels, costs, prefer = soft_study.setup(H, y, nv, pilot, 6, la_bytes)
        path = _above(la.lookahead(H, y, nv, 4, 6, qr.order, [int(v) for v in la_bytes], soft_study.FRAC_A))
        tables = s.cost_tables(costs, prefer, 6, 4)
        agree += path == _above(s.lookahead_path(qr, rot, 6, levels, soft_study.FRAC_A, tables, "variance"))
        agree_gram += path == _above(s.lookahead_path_gram(H, y, nv, 6, qr.order, levels, soft_study.FRAC_A, tables))
    return agree, agree_gram, len(res)


def test_agreement_on_the_eight_study_draws():
    # 64-QAM, 4 layers, 20 dB, a priori at 0.5 bits, minimum-residual order: the study's eight draws
    with Pool(2) as workers:
        counts = workers.map(_draw_agreement, range(1, 9))
    print("agreement per draw (R and yh, Hn and y, REs)", counts)
    for agree, agree_gram, total in counts:
        assert total == 2016
        assert agree >= DRAW_AGREEMENT_MIN, counts
        assert agree_gram >= DRAW_AGREEMENT_GRAM_MIN, counts


@pytest.mark.parametrize("layers,qm,snr,order_mode", [
    (4, 2, 5, m.ORDER_NATURAL), (4, 4, 10, m.ORDER_SORTED), (4, 8, 25, m.ORDER_NATURAL),
    (3, 6, 20, m.ORDER_SORTED), (2, 8, 30, m.ORDER_NATURAL), (2, 4, 0, m.ORDER_SORTED), (3, 2, 8, m.ORDER_NATURAL)])
def test_agreement_on_random_res(layers, qm, snr, order_mode):
    rng = np.random.default_rng(100 * layers + qm)
    count = 150
    agree = agree_gram = 0
    for _ in range(count):
        case = _random_case(rng, layers, qm, snr, order_mode=order_mode)
        path = _above(case.path())
        agree += path == _above(case.float_path())
        agree_gram += path == _above(case.gram_path())
    assert agree / count >= AGREEMENT_MIN, agree
    assert agree_gram / count >= AGREEMENT_MIN, agree_gram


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
    # fields, saturated, zero and random a priori bytes, L = 2 to 4 and every order
    rng = np.random.default_rng(qm + 40)
    record = la.WidthRecord()
    for layers in (2, 3, 4):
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
            order = [int(v) for v in rng.permutation(layers)]
            for frac_a in (0, 3):
                la.lookahead(H, y, nv, layers, qm, order, la_bytes, frac_a, record=record)

    # The rounded products never saturate, and the prior weight and pivot reach their ceilings
    assert record.peak["term_raw"] < 1 << (la.TERM_WIDTH - 1)
    assert record.peak["rhs_term_raw"] < 1 << (la.RHS_TERM_WIDTH - 1)
    assert record.peak["weight"] == la.WEIGHT_MAX
    assert record.peak["pivot"] >= la.WEIGHT_MAX >> la.CHAIN_SHIFT
    unused = {"center"} | ({"mu", "square"} if qm == 2 else set())
    assert set(la.WIDTHS) - unused <= set(record.peak)


@pytest.mark.parametrize("sign", [1, -1])
@pytest.mark.parametrize("layers,qm", [(4, 6), (2, 8), (3, 2)])
def test_full_scale_matched_filter(sign, layers, qm):
    # Every H part at 1 LSB gives sh = 15, and full-scale y takes Z to 2^36 exactly; the path must still be the
    # estimator's on Hn and y, with every a priori byte at zero and with random ones
    rng = np.random.default_rng(layers * qm)
    same = [[(sign, sign)] * layers for _ in range(m.NUM_ANT)]
    mixed = [[(sign, sign)] * layers for _ in range(m.NUM_ANT)]
    mixed[0][layers - 1] = (sign, -sign)
    y = [(-32768, -32768)] * m.NUM_ANT
    for H in (same, mixed):
        for nv in (0x0001, 0x3400, 0xFFFF):
            for la_bytes in ([0] * (layers * qm), [int(v) for v in rng.integers(-128, 128, layers * qm)]):
                case = Case(H, y, nv, layers, qm, la_bytes, order_mode=m.ORDER_SORTED)
                record = la.WidthRecord()
                path = case.path(record)
                assert case.qr.sh == 15
                assert record.peak["rhs"] == 1 << 36
                assert _above(path) == _above(case.gram_path())


def test_widths_on_random_res():
    rng = np.random.default_rng(3)
    record = la.WidthRecord()
    for qm in (2, 4, 6, 8):
        for snr in (-5, 10, 40):
            for _ in range(20):
                case = _random_case(rng, 4, qm, snr, mi=0.9)
                case.path(record)
    assert set(la.WIDTHS) - {"center"} <= set(record.peak)


# ALONG THE PATH


@pytest.mark.parametrize("layers,qm", [(4, 4), (2, 8), (1, 6), (3, 2)])
def test_along_path_continues_the_engine_metric(layers, qm):
    # Leaf, centers and partial distances against the model's own leaf rule, centers and path metric
    rng = np.random.default_rng(layers * 10 + qm)
    amps = m.amplitudes(qm)
    for _ in range(60):
        case = _random_case(rng, layers, qm, 15)
        above = case.path() if layers > 1 else [None]
        out = la.along_path(case.qr, case.rot, qm, above, case.costs, case.prefer, la.WidthRecord())
        assert out.path[1:] == above[1:]
        tables = case.tables
        for k in range(layers):
            assert out.centers[k] == m._center(case.qr, case.rot.yh, out.path, k)
        leaf = s._leaf_choice(out.centers[0], case.qr.R[0][0][0], amps, tables[0][0], tables[1][0])[0]
        assert out.path[0] == leaf
        assert out.peds[0] == s.path_metric(case.qr, case.rot, out.path, tables, qm)
        for k in range(1, layers):
            above_ped = out.peds[k + 1] if k + 1 < layers else 0
            t, u = out.path[k]
            step = m.increment(out.centers[k], case.qr.R[k][k][0], t, u)
            assert out.peds[k] == min(m.DMAX, above_ped + step + tables[0][k][amps.index(t)] +
                                      tables[1][k][amps.index(u)])


def test_single_layer_is_the_soft_leaf_on_yh():
    rng = np.random.default_rng(11)
    for qm in (2, 4, 6, 8):
        for _ in range(30):
            case = _random_case(rng, 1, qm, 10)
            leaf = s._leaf_choice(case.rot.yh[0], case.qr.R[0][0][0], m.amplitudes(qm), case.tables[0][0],
                                  case.tables[1][0])[0]
            path = la.first_path(case.H, case.y, case.nv, case.qr, case.rot, qm, case.la_bytes, FRAC, case.costs,
                                 case.prefer)
            assert path == [leaf]


def test_erased_re_is_a_zero_token():
    rng = np.random.default_rng(12)
    case = _random_case(rng, 3, 4, 10)
    assert la.lookahead(case.H, case.y, case.nv, 3, 4, case.qr.order, case.la_bytes, FRAC, erased=True) == \
        [(0, 0)] * 3


# SPECIAL CASES


@pytest.mark.parametrize("layers,qm", [(4, 6), (2, 8), (3, 4)])
def test_zero_apriori_is_an_mmse_descent(layers, qm):
    # ZAPR: zero means, the constellation energy as variance and zero costs; the path follows the estimator and is
    # not the first descent on every RE
    rng = np.random.default_rng(21 + layers)
    count = 200
    agree = differ = 0
    for _ in range(count):
        case = _random_case(rng, layers, qm, 20, mi=0)
        grp = la.group_record(case.H, layers)
        bundle = la.intake(grp, case.y, case.nv, case.la_bytes, FRAC, qm)
        assert all(c == 0 for c in bundle.costs) and all(p == (0, 0) for p in bundle.prior)
        assert bundle.variances == [m.NORM[qm] << 16] * layers
        path = case.path()
        agree += _above(path) == _above(case.gram_path())
        differ += _above(path) != [tuple(v) for v in case.rot.babai[1:]]

        # The ZAPR flag overrides whatever bytes the RE holds
        junk = [int(v) for v in rng.integers(-128, 128, layers * qm)]
        assert la.lookahead(case.H, case.y, case.nv, layers, qm, case.qr.order, junk, FRAC, zapr=True) == path
    assert agree / count >= AGREEMENT_MIN, agree
    assert differ > 0


def test_zero_diagonal_levels():
    rng = np.random.default_rng(31)
    record = la.WidthRecord()
    agree = count = 0
    for layers, qm in ((4, 6), (3, 4), (2, 8), (4, 2)):
        for _ in range(50):
            H = random_channel(rng, layers, qm)
            for a in range(m.NUM_ANT):
                H[a][layers - 1] = H[a][0]
            case = _random_case(rng, layers, qm, 20, order_mode=m.ORDER_SORTED, H=H)
            assert any(case.qr.zdiag)
            grp = la.group_record(H, layers)
            bundle = la.intake(grp, case.y, case.nv, case.la_bytes, FRAC, qm, record)
            out = la.chain(bundle, grp.gram, case.qr.order, qm, record)
            agree += _above(out.path) == _above(case.gram_path())
            count += 1
    assert agree / count >= 0.95, agree


def test_zero_channel_follows_the_prior():
    # G = 0 and z = 0 with a small noise variance: every pivot sits at its floor, the eliminated terms are zero, and each
    # level takes the amplitude of smallest cost, ties to the smaller one
    rng = np.random.default_rng(33)
    H = [[(0, 0)] * 4 for _ in range(m.NUM_ANT)]
    y = [(int(v), int(w)) for v, w in rng.integers(-3000, 3000, (4, 2))]
    for _ in range(20):
        la_bytes = [int(v) for v in rng.integers(-128, 128, 16)]
        case = Case(H, y, 0x2100, 4, 4, la_bytes)
        grp = la.group_record(H, 4)
        bundle = la.intake(grp, y, case.nv, la_bytes, FRAC, 4)
        out = la.chain(bundle, grp.gram, [0, 1, 2, 3], 4)
        assert all(a == 0 for a in out.alpha[1:])
        assert out.pivots == [la.PIVOT_MIN] * 3
        for k in range(1, 4):
            for dim, table in ((0, case.tables[0][k]), (1, case.tables[1][k])):
                best = min(table)
                assert table[m.amplitudes(4).index(out.path[k][dim])] == best
                assert out.path[k][dim] == min(t for n, t in enumerate(m.amplitudes(4)) if table[n] == best)


def test_certain_symbols_follow_their_prior():
    # Saturated a priori bytes that agree with the sent bits: every level's variance is at its floor and the
    # path is the sent point
    rng = np.random.default_rng(41)
    for layers, qm in ((4, 8), (2, 4), (3, 2)):
        for _ in range(40):
            H, symbols, y, nv, _ = random_re(rng, layers, qm, 20)
            bits = [b for t, u in symbols for b in m.symbol_bits(qm, t, u)]
            la_bytes = [-127 if b else 127 for b in bits]
            case = Case(H, y, nv, layers, qm, la_bytes, frac_a=0)
            grp = la.group_record(H, layers)
            bundle = la.intake(grp, y, nv, la_bytes, 0, qm)
            assert bundle.variances == [la.VARIANCE_MIN] * layers
            sent = [tuple(symbols[layer]) for layer in case.qr.order]
            assert _above(case.path()) == sent[1:]


def test_first_path_keeps_the_unlimited_answer():
    rng = np.random.default_rng(51)
    for _ in range(25):
        case = _random_case(rng, 4, 4, 12)
        path = la.first_path(case.H, case.y, case.nv, case.qr, case.rot, 4, case.la_bytes, FRAC, case.costs,
                             case.prefer)
        plain = s.soft_search(case.qr, case.rot, 4, m.RADIUS_NONE, case.costs, case.prefer)
        ahead = s.soft_search(case.qr, case.rot, 4, m.RADIUS_NONE, case.costs, case.prefer, first_path=path)
        assert (ahead.d_ml, ahead.ml_bits, ahead.lam) == (plain.d_ml, plain.ml_bits, plain.lam)


def test_detect_lookahead_runs_the_path():
    # The top-level entry point: the look-ahead path as the first descent, and hsd_model.detect for the rest
    rng = np.random.default_rng(61)
    for layers, qm in ((4, 6), (2, 4), (1, 8)):
        cfg = m.Config(layers, qm, m.ORDER_SORTED, 4, FRAC, 127, 32, soft=True, apr_frac=FRAC)
        differ = 0
        for _ in range(30):
            case = _random_case(rng, layers, qm, 15, order_mode=m.ORDER_SORTED)
            det = s.detect_lookahead(case.H, case.y, case.nv, cfg, node_limit=32, qr=case.qr, la=case.la_bytes)
            path = la.first_path(case.H, case.y, case.nv, case.qr, case.rot, qm, case.la_bytes, FRAC, case.costs,
                                 case.prefer)
            assert det.first_path == path
            res = m.search(case.qr, case.rot, qm, 4, 32, 32, costs=case.costs, prefer=case.prefer, first_path=path)
            assert (det.res.nodes, det.res.ml_bits, det.res.lam) == (res.nodes, res.ml_bits, res.lam)
            plain = m.detect(case.H, case.y, case.nv, cfg, node_limit=32, qr=case.qr, la=case.la_bytes)
            differ += plain.first_path != det.first_path
        if layers == 1:
            assert differ == 0
        elif layers == 4:
            assert differ > 0
    hard = m.Config(4, 4, m.ORDER_NATURAL, 4, FRAC, 127, 32)
    case = _random_case(rng, 4, 4, 15)
    ours = s.detect_lookahead(case.H, case.y, case.nv, hard, node_limit=32)
    theirs = m.detect(case.H, case.y, case.nv, hard, node_limit=32)
    assert (ours.llr, ours.hard) == (theirs.llr, theirs.hard)
