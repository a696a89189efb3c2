import os
import sys
from types import SimpleNamespace

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hsd_model as m  # noqa: E402
import soft_model as s  # noqa: E402
from hsd_channel import random_re  # noqa: E402

FRAC = 3
EXACT_CASES = [(4, 4, 60), (2, 6, 150), (2, 8, 40)]


def _draw(rng, layers, qm, snr, mi=0.5, order_mode=m.ORDER_NATURAL):
    H, symbols, y, nv, sigma2 = random_re(rng, layers, qm, snr)
    bits = [b for t, u in symbols for b in m.symbol_bits(qm, t, u)]
    la = s.apriori_llrs(rng, bits, mi, FRAC)
    qr = m.qr_group(H, layers, order_mode)
    rot = m.rotate(qr, y, nv, qm, FRAC, 127)
    la_level = s.to_levels(qr, list(la), qm)
    costs = [s.apriori_cost(v, qr, rot, FRAC) for v in la_level]
    prefer = [s.preferred_bit(v) for v in la_level]
    return SimpleNamespace(H=H, y=y, sigma2=sigma2, bits=bits, la=la, qr=qr, rot=rot, la_level=la_level,
                           costs=costs, prefer=prefer)


def _exhaustive(qr, rot, qm, costs, prefer, ml_bits):
    # Every lattice point in the integer metric with its a priori cost; independent of the search
    size = qr.layers
    amps = np.array(m.amplitudes(qm), dtype=np.int64)
    side = len(amps)
    tables = s.cost_tables(costs, prefer, qm, size)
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
        a = ((e_re[:, None] - r * amps[None, :]) ** 2 >> 16) + np.array(tables[0][k])[None, :]
        b = ((e_im[:, None] - r * amps[None, :]) ** 2 >> 16) + np.array(tables[1][k])[None, :]
        metric = (metric[:, None, None] + a[:, :, None] + b[:, None, :]).reshape(-1)
        sym_t = np.repeat(sym_t, side * side, axis=0)
        sym_u = np.repeat(sym_u, side * side, axis=0)
        sym_t[:, k] = np.tile(np.repeat(amps, side), len(metric) // (side * side))
        sym_u[:, k] = np.tile(np.tile(amps, side), len(metric) // (side * side))
    metric = np.minimum(m.DMAX, metric)
    dimension = np.array([m.symbol_bits(qm, a, a)[0::2] for a in m.amplitudes(qm)], dtype=np.int8)
    bits = np.zeros((len(metric), size * qm), dtype=np.int8)
    for k in range(size):
        bits[:, k * qm:(k + 1) * qm:2] = dimension[np.searchsorted(amps, sym_t[:, k])]
        bits[:, k * qm + 1:(k + 1) * qm:2] = dimension[np.searchsorted(amps, sym_u[:, k])]
    d_min = int(metric.min())
    points = [list(map(int, bits[p])) for p in np.flatnonzero(metric == d_min)]
    lam = [int(metric[bits[:, b] != ml_bits[b]].min()) for b in range(size * qm)]
    return d_min, points, lam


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


# COSTS AND SIGN RULES


def test_cost_in_metric_units():
    rng = np.random.default_rng(7)
    for _ in range(50):
        case = _draw(rng, 4, 6, float(rng.uniform(5, 30)))
        rot, qr = case.rot, case.qr
        # One metric unit is 2^(16 - 2 sh) / sigma^2 in natural units
        unit = 2.0 ** (16 - 2 * qr.sh) / (rot.nv_m * 2.0 ** rot.nv_e)
        for la, cost in zip(case.la_level, case.costs):
            exact = abs(la) / 2 ** FRAC / unit
            assert abs(cost - exact) <= 0.5 + 1e-9
        assert s.apriori_cost(0, qr, rot, FRAC) == 0


def test_preferred_bit_and_cost_tables():
    assert s.preferred_bit(5) == 0 and s.preferred_bit(-1) == 1 and s.preferred_bit(0) == 0
    qm = 6
    costs = [3, 5, 7, 11, 13, 17]
    prefer = [0, 1, 1, 0, 0, 1]
    tables = s.cost_tables(costs, prefer, qm, 1)
    for t in m.amplitudes(qm):
        for u in m.amplitudes(qm):
            bits = m.symbol_bits(qm, t, u)
            want = sum(c for c, b, p in zip(costs, bits, prefer) if b != p)
            assert s.symbol_cost((t, u), 0, tables, qm) == want


def test_clip_moves_with_the_prior():
    # Agreeing bits get D + RCLIP + a, disagreeing ones D + RCLIP - a, never below D
    lam = [m.DMAX] * 4
    out = s.soft_clipped_lam(lam, 100, [0, 0, 1, 1], 50, m.RADIUS_FIXED, [m.DMAX] * 8, None, [20, 20, 80, 20],
                             [0, 1, 0, 1])
    assert out == [170, 130, 100, 170]
    spheres = [0, 0, 0, 0]
    rho = [10] + [m.DMAX] * 7
    out = s.soft_clipped_lam(lam, 100, [0, 0, 1, 1], 50, 4, rho, spheres, [20, 20, 80, 20], [0, 1, 0, 1])
    assert out == [130, 100, 100, 130]
    assert s.soft_clipped_lam([5, 6], 0, [0, 1], 1, m.RADIUS_NONE, None, None, [9, 9], [0, 0]) == [5, 6]


def _unit_rot(rclip):
    # One metric unit per LLR step
    return SimpleNamespace(rclip=rclip, invn=1 << 16, lsh=16)


@pytest.mark.parametrize("clip,la,channel,want", [(127, 127, 40, 40), (64, 80, 30, 30), (64, 80, -30, -30),
                                                   (127, -100, 20, 20), (64, 80, 100, 64), (127, -100, 120, 120),
                                                   (64, -100, 120, 64)])
def test_extrinsic_is_not_taken_from_a_clipped_posterior(clip, la, channel, want):
    # One layer of QPSK, bit 0 carries the case; F equals the a priori fraction bits
    qr = SimpleNamespace(order=[0], layers=1)
    rot = _unit_rot(clip)
    posterior = channel + la
    ml = [0 if posterior >= 0 else 1, 0]
    costs = [abs(la), 0]
    prefer = [s.preferred_bit(la), 0]
    res = SimpleNamespace(d_ml=1000, ml_bits=ml, lam=[1000 + abs(posterior), m.DMAX], rho=[m.DMAX] * 8)
    for radius in (m.RADIUS_NONE, m.RADIUS_FIXED):
        out = s.soft_llrs(qr, rot, res, 2, clip, radius, [la, 0], FRAC, FRAC, costs, prefer)
        assert out[0] == want, (radius, out)
        assert out[1] == clip
        posterior_out = s.soft_llrs(qr, rot, res, 2, clip, radius, [la, 0], FRAC, FRAC, costs, prefer,
                                    extrinsic=False)
        assert posterior_out[0] == max(-clip, min(clip, posterior))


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


# SOFT SEARCH


def test_zero_prior_search_is_the_hard_search():
    rng = np.random.default_rng(12)
    for i in range(60):
        layers, qm = [(4, 4), (2, 6), (4, 6), (3, 8), (1, 4)][i % 5]
        H, _, y, nv, _ = random_re(rng, layers, qm, (10, 20, 30)[i % 3])
        qr = m.qr_group(H, layers, i % 2)
        rot = m.rotate(qr, y, nv, qm, FRAC, 127)
        radius = i % 8
        avg, cap = [(None, None), (16, 40), (64, 512)][i % 3]
        hard = m.search(qr, rot, qm, radius, cap, avg)
        zero = [0] * (layers * qm)
        soft = s.soft_search(qr, rot, qm, radius, zero, zero, cap, avg)
        assert (soft.nodes, soft.d_ml, soft.ml_bits, soft.lam, soft.rho) == \
               (hard.nodes, hard.d_ml, hard.ml_bits, hard.lam, hard.rho), i
        assert soft.trace == hard.trace, i


@pytest.mark.parametrize("layers,qm,count", EXACT_CASES)
def test_unlimited_soft_search_reaches_the_exhaustive_point(layers, qm, count):
    rng = np.random.default_rng(100 * layers + qm)
    ties = near = total = 0
    for i in range(count):
        mi = (0.5, 0.2, 0.9)[i % 3]
        case = _draw(rng, layers, qm, (10, 20, 30)[i % 3], mi, i % 2)
        res = s.soft_search(case.qr, case.rot, qm, m.RADIUS_NONE, case.costs, case.prefer, tight=i % 4 != 3)
        assert res.ending == "done"
        d_min, points, lam = _exhaustive(case.qr, case.rot, qm, case.costs, case.prefer, res.ml_bits)
        assert res.d_ml == d_min, i
        assert res.ml_bits in points, i
        assert res.lam == lam, i
        ties += len(points) > 1

        # A posteriori LLRs against floating-point max-log with the same prior
        got = s.soft_llrs(case.qr, case.rot, res, qm, 127, m.RADIUS_NONE, case.la, FRAC, FRAC, case.costs,
                          case.prefer, extrinsic=False)
        want = s.maxlog_apriori_float(case.H, case.y, case.sigma2, qm, layers, case.la / (1 << FRAC))
        want = np.clip(np.rint(want * (1 << FRAC)), -127, 127)
        near += int((np.abs(np.array(got) - want) <= 1).sum())
        total += len(got)
    print(f"{ties} of {count} tied, {near / total:.4f} of a posteriori LLRs within one LSB")
    assert near >= 0.99 * total


@pytest.mark.parametrize("layers,qm,radius", [(4, 4, m.RADIUS_NONE), (2, 6, m.RADIUS_NONE), (4, 6, m.RADIUS_FIXED)])
def test_seed_and_first_path_keep_the_answer(layers, qm, radius):
    rng = np.random.default_rng(13 + qm)
    for i in range(20):
        case = _draw(rng, layers, qm, 20)
        tables = s.cost_tables(case.costs, case.prefer, qm, layers)
        path = s.lookahead_path(case.qr, case.rot, qm, case.la_level, FRAC, tables,
                                ("variance", "mean", "greedy")[i % 3])
        plain = s.soft_search(case.qr, case.rot, qm, radius, case.costs, case.prefer)
        seeded = s.soft_search(case.qr, case.rot, qm, radius, case.costs, case.prefer, seed=path)
        first = s.soft_search(case.qr, case.rot, qm, radius, case.costs, case.prefer, first_path=path)
        want = s.soft_llrs(case.qr, case.rot, plain, qm, 127, radius, case.la, FRAC, FRAC, case.costs, case.prefer)
        for res in (seeded, first):
            assert res.ending == "done"
            assert res.d_ml == plain.d_ml, i
            if radius == m.RADIUS_NONE:
                assert res.lam == plain.lam, i
            got = s.soft_llrs(case.qr, case.rot, res, qm, 127, radius, case.la, FRAC, FRAC, case.costs, case.prefer)
            assert got == want, i

        # The first turn of the first-path search is the look-ahead leaf
        assert first.trace[0].rule == "leaf"
        leaf = s._leaf_choice(m._center(case.qr, case.rot.yh, path, 0), case.qr.R[0][0][0],
                              m.amplitudes(qm), tables[0][0], tables[1][0])[0]
        assert first.trace[0].sym == leaf
        assert first.trace[0].ped == s.path_metric(case.qr, case.rot, [leaf] + list(path[1:]), tables, qm)


def test_lookahead_follows_a_certain_prior():
    rng = np.random.default_rng(14)
    for i in range(10):
        case = _draw(rng, 4, 6, 5)
        sent = s.to_levels(case.qr, case.bits, 6)
        la_level = [s.LA_MAX * (1 - 2 * b) for b in sent]
        costs = [s.apriori_cost(v, case.qr, case.rot, FRAC) for v in la_level]
        tables = s.cost_tables(costs, [s.preferred_bit(v) for v in la_level], 6, 4)
        for estimator in ("variance", "mean", "greedy"):
            path = s.lookahead_path(case.qr, case.rot, 6, la_level, FRAC, tables, estimator)
            assert [b for sym in path for b in m.symbol_bits(6, *sym)] == sent


def test_posterior_sign_and_extrinsic_difference():
    rng = np.random.default_rng(15)
    checked = 0
    for i in range(30):
        case = _draw(rng, 4, 6, 20)
        res = s.soft_search(case.qr, case.rot, 6, m.RADIUS_NONE, case.costs, case.prefer, 64, 64)
        post = s.soft_llrs(case.qr, case.rot, res, 6, 127, m.RADIUS_NONE, case.la, FRAC, FRAC, case.costs,
                           case.prefer, extrinsic=False)
        ext = s.soft_llrs(case.qr, case.rot, res, 6, 127, m.RADIUS_NONE, case.la, FRAC, FRAC, case.costs,
                          case.prefer)
        hard = s.from_levels(case.qr, res.ml_bits, 6)
        lam = s.from_levels(case.qr, res.lam, 6)
        for value, extrinsic, prior, bit, reached in zip(post, ext, case.la, hard, lam):
            # A posteriori LLRs show the hard decision, and zero only on an exact tie
            if value == 0:
                assert reached == res.d_ml
            else:
                assert (value < 0) == bool(bit)
            if reached == m.DMAX:
                assert extrinsic == (-127 if bit else 127)
            elif abs(value) < 127:
                assert extrinsic == max(-127, min(127, value - prior))
                checked += 1
    assert checked > 150
