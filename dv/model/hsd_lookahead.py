import math
from dataclasses import dataclass, field
from fractions import Fraction
from types import SimpleNamespace

from hsd_model import (DMAX, NUM_ANT, ZERO_DIAG_MIN, _center, _leaf_choice, amplitudes, apriori_cost, cmul,
                       cmul_conj, cost_tables, dist1, fits, preferred_bit, read_apriori, sat)

# CONSTANTS
MOMENT_FRAC = 16  # fraction bits of tau, rho, the means and the variances
INDEX_MAX = 127  # moment table index, in eighths of a natural LLR unit
VARIANCE_MIN = 64  # 2^-10 squared lattice steps
WEIGHT_MAX = (1 << 40) - 1
CHAIN_SHIFT = 12  # the chain works in units of 2^12 G units
PIVOT_MIN = ZERO_DIAG_MIN >> CHAIN_SHIFT
RECIP_INDEX_BITS = 8
RECIP_STEP_BITS = 8  # bits between table points, interpolated
RECIP_FRAC = 18  # a reciprocal value stands for 1 / (1 + f) as 2^18 / (1 + f)
TERM_LEAD = 2  # a row's products are rounded to 2^(b - 2), b the bit length of its pivot
TERM_WIDTH = 28  # conj(N[i][k]) N[i][j] after that rounding
RHS_TERM_WIDTH = 41  # conj(N[i][k]) W_i after that rounding

# Widths, two's complement unless listed in UNSIGNED
WIDTHS = {
    "tau": 18,
    "rho": 17,
    "mu": 20,
    "square": 24,
    "mean": 21,
    "variance": 25,
    "weight": 40,
    "matched": 35,
    "rhs": 38,
    "prior": 33,
    "loaded": 29,
    "cost": 24,
    "gram": 25,
    "gram_diag": 36,
    "numerator": 26,
    "schur": 26,
    "pivot": 29,
    "term": TERM_WIDTH,
    "rhs_term": RHS_TERM_WIDTH,
    "alpha": 24,
    "reduced": 39,
    "beta": 40,
    "choice": 44,
    "center": 30,
}
UNSIGNED = {"rho", "mu", "square", "variance", "weight", "loaded", "cost", "gram_diag", "pivot", "alpha"}

# TABLES


def _round_half_up(value):
    return math.floor(value + Fraction(1, 2))


def generate_tables():
    # Moment tables, the only place with floating point, and the reciprocal table, exact
    tanh = []
    sech2 = []
    for index in range(INDEX_MAX + 1):
        x = index / 16.0
        tanh.append(int(math.floor(math.tanh(x) * (1 << MOMENT_FRAC) + 0.5)))
        sech2.append(int(math.floor((1 << MOMENT_FRAC) / math.cosh(x) ** 2 + 0.5)))
    steps = 1 << RECIP_INDEX_BITS
    recip = [_round_half_up(Fraction(1 << (RECIP_FRAC + RECIP_INDEX_BITS), steps + index)) for index in range(steps + 1)]
    return tanh, sech2, recip


# round(2^16 tanh(x / 16)) and round(2^16 / cosh(x / 16)^2) for x = 0 to 127
TANH_TABLE = [
    0, 4091, 8150, 12146, 16051, 19838, 23485, 26973, 30285, 33412, 36346, 39084, 41625, 43972, 46131, 48108, 49912,
    51552, 53038, 54382, 55593, 56683, 57660, 58536, 59320, 60019, 60643, 61199, 61694, 62134, 62524, 62871, 63179,
    63451, 63693, 63907, 64096, 64263, 64412, 64543, 64659, 64761, 64852, 64932, 65003, 65065, 65120, 65169, 65212,
    65250, 65283, 65313, 65339, 65362, 65383, 65401, 65417, 65431, 65443, 65454, 65464, 65472, 65480, 65486, 65492,
    65497, 65502, 65506, 65509, 65512, 65515, 65518, 65520, 65522, 65523, 65525, 65526, 65527, 65528, 65529, 65530,
    65531, 65531, 65532, 65532, 65533, 65533, 65534, 65534, 65534, 65534, 65534, 65535, 65535, 65535, 65535, 65535,
    65535, 65535, 65535, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536,
    65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536, 65536,
]
SECH2_TABLE = [
    65536, 65281, 64523, 63285, 61605, 59531, 57120, 54435, 51541, 48501, 45378, 42227, 39098, 36032, 33064, 30221,
    27523, 24984, 22612, 20410, 18377, 16511, 14805, 13252, 11843, 10569, 9420, 8386, 7459, 6628, 5885, 5222, 4630,
    4103, 3635, 3218, 2849, 2520, 2229, 1971, 1743, 1540, 1361, 1203, 1063, 939, 829, 732, 647, 571, 504, 445, 393,
    347, 306, 270, 239, 211, 186, 164, 145, 128, 113, 100, 88, 78, 68, 60, 53, 47, 42, 37, 32, 29, 25, 22, 20, 17,
    15, 13, 12, 11, 9, 8, 7, 6, 6, 5, 4, 4, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0,
    0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
]
RECIP_TABLE = generate_tables()[2]


# WIDTH RECORD


@dataclass
class WidthRecord:
    # Largest magnitude seen per quantity, for the range tests
    peak: dict = field(default_factory=dict)

    def check(self, name, value):
        width = WIDTHS[name]
        if name in UNSIGNED:
            assert 0 <= value < (1 << width), f"{name} = {value} outside {width}-bit unsigned"
        else:
            assert fits(value, width), f"{name} = {value} outside {width}-bit signed"
        if abs(value) > self.peak.get(name, -1):
            self.peak[name] = abs(value)
        return value

    def note(self, name, value):
        # A value before a saturation, recorded but not checked
        if abs(value) > self.peak.get(name, -1):
            self.peak[name] = abs(value)

    def check_pair(self, name, value):
        self.check(name, value[0])
        self.check(name, value[1])
        return value


_NO_RECORD = WidthRecord()

# A PRIORI MOMENTS


def bit_moments(la, frac_a):
    # tau = E[1 - 2b] and rho = 1 - tau^2 of one bit, both with 16 fraction bits
    la = max(-127, int(la))
    index = min(INDEX_MAX, abs(la) << (3 - frac_a))
    tau = TANH_TABLE[index]
    return (-tau if la < 0 else tau), SECH2_TABLE[index]


def dimension_moments(taus, rhos, record=_NO_RECORD):
    # Mean and variance of a PAM amplitude x0 M1 with M_i = 2^(h-i) - x_i M_(i+1), M_h = 1
    half = len(taus)
    one = 1 << MOMENT_FRAC
    rnd = 1 << (MOMENT_FRAC - 1)
    mu = [0] * (half + 1)
    mu[half] = one
    for i in range(half - 1, 0, -1):
        mu[i] = record.check("mu", (1 << (half - i + MOMENT_FRAC)) - ((taus[i] * mu[i + 1] + rnd) >> MOMENT_FRAC))
    mean = record.check("mean", (taus[0] * mu[1] + rnd) >> MOMENT_FRAC)

    squares = [0] * (half + 1)
    squares[half] = one
    for j in range(1, half):
        squares[j] = record.check("square", (mu[j] * mu[j] + rnd) >> MOMENT_FRAC)
    total = sum(rhos[i] * squares[i + 1] for i in range(half))
    variance = record.check("variance", (total + rnd) >> MOMENT_FRAC)
    return mean, variance


def level_moments(la_bits, frac_a, qm, record=_NO_RECORD):
    # Complex mean and floored variance of one symbol from its Qm a priori bytes
    moments = [bit_moments(la, frac_a) for la in la_bits]
    for tau, rho in moments:
        record.check("tau", tau)
        record.check("rho", rho)
    mean_i, var_i = dimension_moments([moments[q][0] for q in range(0, qm, 2)],
                                      [moments[q][1] for q in range(0, qm, 2)], record)
    mean_q, var_q = dimension_moments([moments[q][0] for q in range(1, qm, 2)],
                                      [moments[q][1] for q in range(1, qm, 2)], record)
    variance = record.check("variance", max(VARIANCE_MIN, var_i + var_q))
    return (mean_i, mean_q), variance


# RECIPROCAL


def recip(value):
    # Normalized reciprocal r and bit length b of a positive value x, with 1/x close to r 2^-(18 + b - 1): the
    # table at the top 8 bits below the leading one, interpolated on the next 8
    bits = value.bit_length()
    lead = RECIP_INDEX_BITS + RECIP_STEP_BITS
    top = ((value << lead) >> (bits - 1)) - (1 << lead)
    index = top >> RECIP_STEP_BITS
    step = top & ((1 << RECIP_STEP_BITS) - 1)
    slope = RECIP_TABLE[index] - RECIP_TABLE[index + 1]
    return RECIP_TABLE[index] - ((slope * step + (1 << (RECIP_STEP_BITS - 1))) >> RECIP_STEP_BITS), bits


def _shift_round(value, shift):
    # value 2^-shift, rounded half up, for a shift of either sign
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def prior_weight(variance, nv_m, nv_e, sh, record=_NO_RECORD):
    # g = sigma^2 2^(2 sh) / v in squared Hn units per squared lattice step, the units of G
    mult, bits = recip(variance)
    product = max(1, nv_m) * mult
    weight = _shift_round(product, RECIP_FRAC - 16 + bits - 1 - nv_e - 2 * sh)
    return record.check("weight", min(WEIGHT_MAX, weight))


# GROUP RECORD


@dataclass
class GroupRecord:
    sh: int
    h: list  # h[a][l], the channel before the exponent, layer order
    gram: list  # G[i][j] of Hn, layer order, every entry


def group_record(H, layers):
    # What QR hands over at the start of a soft group: the exponent, the raw columns and G of Hn, as QR forms them
    peak = max(abs(H[a][l][p]) for a in range(NUM_ANT) for l in range(layers) for p in (0, 1))
    sh = 16 - peak.bit_length() if 0 < peak < (1 << 15) else 0
    h = [[tuple(H[a][l]) for l in range(layers)] for a in range(NUM_ANT)]

    def inner(i, j):
        parts = [cmul_conj(h[a][i], h[a][j]) for a in range(NUM_ANT)]
        return sum(p[0] for p in parts) << (2 * sh), sum(p[1] for p in parts) << (2 * sh)

    return GroupRecord(sh, h, [[inner(i, j) for j in range(layers)] for i in range(layers)])


# INTAKE


@dataclass
class Bundle:
    # Per layer, in layer order: what waits for the order
    rhs: list  # z_l 2^sh, chain units
    prior: list  # g_l m_l, chain units
    loaded: list  # G_ll + g_l, chain units
    costs: list  # a_b per bit, layer order
    prefer: list  # p_b per bit, layer order
    means: list
    variances: list
    weights: list


def noise_fields(nv):
    nv_m = nv & 0xFFF
    return max(1, nv_m), (nv >> 12) & 0xF


def intake(grp, y, nv, la_bytes, frac_a, qm, record=_NO_RECORD):
    # One soft RE in layer order; la_bytes in output order, all zeros with ZAPR
    layers = len(grp.gram)
    nv_m, nv_e = noise_fields(nv)
    la_bits = [read_apriori(v) for v in la_bytes]
    scale = SimpleNamespace(sh=grp.sh, nv_m=nv_m, nv_e=nv_e)
    costs = [record.check("cost", apriori_cost(v, scale, scale, frac_a)) for v in la_bits]
    prefer = [preferred_bit(v) for v in la_bits]

    bundle = Bundle([], [], [], costs, prefer, [], [], [])
    for l in range(layers):
        mean, variance = level_moments(la_bits[l * qm:(l + 1) * qm], frac_a, qm, record)
        weight = prior_weight(variance, nv_m, nv_e, grp.sh, record)

        # Matched filter on the raw channel, exact, then both exponents at once
        re = im = 0
        for a in range(NUM_ANT):
            p = cmul_conj(grp.h[a][l], y[a])
            re += p[0]
            im += p[1]
        record.check_pair("matched", (re, im))
        rhs = record.check_pair("rhs", tuple(_shift_round(part, CHAIN_SHIFT - 2 * grp.sh) for part in (re, im)))
        prior = record.check_pair("prior", tuple(_shift_round(weight * part, MOMENT_FRAC + CHAIN_SHIFT)
                                                 for part in mean))
        diagonal = record.check("gram_diag", grp.gram[l][l][0])
        loaded = record.check("loaded", _shift_round(diagonal + weight, CHAIN_SHIFT))

        bundle.rhs.append(rhs)
        bundle.prior.append(prior)
        bundle.loaded.append(loaded)
        bundle.means.append(mean)
        bundle.variances.append(variance)
        bundle.weights.append(weight)
    return bundle


# CHAIN


@dataclass
class Chain:
    path: list  # (t, u) by level, None at level 0
    alpha: list  # by level, None at level 0
    beta: list
    pivots: list  # d_k for the levels below the root
    numerators: list  # N[k][j] for j > k
    reduced: list  # V_k, the right-hand side without the level's own prior


def _eliminated(column, value, pivot, width, name, record):
    # conj(N[i][k]) value / d_i: the exact product, rounded to 2^(b - 2) and saturated, then scaled by the
    # pivot's reciprocal
    mult, bits = pivot
    raw = [_shift_round(part, bits - TERM_LEAD) for part in cmul_conj(column, value)]
    record.note(name + "_raw", max(map(abs, raw)))
    first = record.check_pair(name, tuple(sat(part, width) for part in raw))
    return tuple(_shift_round(part * mult, RECIP_FRAC - 1 + TERM_LEAD) for part in first)


def _choose(alpha, beta, costs, amps, record):
    # Amplitude of smallest alpha t^2 - 2 beta t + 2^4 c(t), ties to the lower one
    best = None
    pick = None
    for n, t in enumerate(amps):
        value = record.check("choice", alpha * t * t - 2 * beta * t + (costs[n] << (16 - CHAIN_SHIFT)))
        if best is None or value < best:
            best, pick = value, t
    return pick


def chain(bundle, gram, order, qm, record=_NO_RECORD):
    # Levels L-1 to 1 of the look-ahead descent once the order is known
    size = len(order)
    amps = amplitudes(qm)

    # Selection into level order, from the upper triangle in chain units
    def ap(i, j):
        a, b = order[i], order[j]
        if a <= b:
            return tuple(_shift_round(part, CHAIN_SHIFT) for part in gram[a][b])
        re, im = (_shift_round(part, CHAIN_SHIFT) for part in gram[b][a])
        return re, -im

    costs = [bundle.costs[order[k] * qm + q] for k in range(size) for q in range(qm)]
    prefer = [bundle.prefer[order[k] * qm + q] for k in range(size) for q in range(qm)]
    cost_i, cost_q = cost_tables(costs, prefer, qm, size)
    for k in range(size):
        for j in range(k, size):
            record.check_pair("gram", ap(k, j))

    # LDL^H rows from level 0 up, and the look-ahead terms of every level above the leaf
    numer = [[None] * size for _ in range(size)]
    scales = [None] * size
    solved = [None] * size
    reduced = [None] * size
    alpha = [None] * size
    pivots = []
    for k in range(size):
        taken = 0
        for i in range(k):
            taken += _eliminated(numer[i][k], numer[i][k], scales[i], TERM_WIDTH, "term", record)[0]
        for j in range(k + 1, size):
            re, im = ap(k, j)
            for i in range(k):
                p = _eliminated(numer[i][k], numer[i][j], scales[i], TERM_WIDTH, "term", record)
                re -= p[0]
                im -= p[1]
            numer[k][j] = record.check_pair("numerator", (re, im))
        re, im = bundle.rhs[order[k]]
        for i in range(k):
            p = _eliminated(numer[i][k], solved[i], scales[i], RHS_TERM_WIDTH, "rhs_term", record)
            re -= p[0]
            im -= p[1]
        reduced[k] = record.check_pair("reduced", (re, im))
        record.check("schur", taken)
        if k >= 1:
            alpha[k] = record.check("alpha", max(0, ap(k, k)[0] - taken))
        if k == size - 1:
            break

        pivot = record.check("pivot", max(PIVOT_MIN, bundle.loaded[order[k]] - taken))
        pivots.append(pivot)
        scales[k] = recip(pivot)
        prior = bundle.prior[order[k]]
        solved[k] = record.check_pair("reduced", (reduced[k][0] + prior[0], reduced[k][1] + prior[1]))

    # Descent from the root, one choice per dimension
    path = [None] * size
    beta = [None] * size
    for k in range(size - 1, 0, -1):
        re, im = reduced[k]
        for j in range(k + 1, size):
            p = cmul(numer[k][j], path[j])
            re -= p[0]
            im -= p[1]
        beta[k] = record.check_pair("beta", (re, im))
        path[k] = (_choose(alpha[k], re, cost_i[k], amps, record), _choose(alpha[k], im, cost_q[k], amps, record))
    return Chain(path, alpha, beta, pivots, numer, reduced)


def lookahead(H, y, nv, layers, qm, order, la_bytes, frac_a, erased=False, zapr=False, record=_NO_RECORD):
    # The whole unit for one RE: its path by level, None at level 0, and zeros for an erased RE. A ZAPR RE runs
    # with every byte at zero, whatever la_bytes holds.
    if erased:
        return [(0, 0)] * layers
    if zapr:
        la_bytes = [0] * (layers * qm)
    grp = group_record(H, layers)
    bundle = intake(grp, y, nv, la_bytes, frac_a, qm, record)
    return chain(bundle, grp.gram, order, qm, record).path


# ALONG THE PATH


@dataclass
class Descent:
    path: list  # (t, u) by level, the soft leaf at level 0
    centers: list  # e_k along the path
    peds: list  # PED_0 to PED_(L-1), with costs


def along_path(qr, rot, qm, path, costs, prefer, record=_NO_RECORD):
    # Rotation's part: centers and partial distances with costs along the given levels L-1 to 1, then the
    # soft leaf. costs and prefer are per bit by level, as the search takes them.
    size = qr.layers
    amps = amplitudes(qm)
    cost_i, cost_q = cost_tables(costs, prefer, qm, size)
    full = list(path[:size])
    centers = [None] * size
    peds = [0] * (size + 1)
    for k in range(size - 1, -1, -1):
        centers[k] = record.check_pair("center", _center(qr, rot.yh, full, k))
        r = qr.R[k][k][0]
        if k == 0:
            full[0] = _leaf_choice(centers[0], r, amps, cost_i[0], cost_q[0]).sym
        t, u = full[k]
        cost = cost_i[k][amps.index(t)] + cost_q[k][amps.index(u)]
        peds[k] = min(DMAX, peds[k + 1] + dist1(centers[k][0], r, t) + dist1(centers[k][1], r, u) + cost)
    return Descent(full, centers, peds[:size])


def first_path(H, y, nv, qr, rot, qm, la_bytes, frac_a, costs, prefer):
    # First descent of a soft RE: the look-ahead path above the leaf (none at L = 1) and the soft leaf
    above = [None] * qr.layers
    if qr.layers >= 2:
        above = lookahead(H, y, nv, qr.layers, qm, qr.order, la_bytes, frac_a)
    return along_path(qr, rot, qm, above, costs, prefer).path
