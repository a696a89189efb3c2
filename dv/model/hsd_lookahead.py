import math
from dataclasses import dataclass, field
from math import isqrt

from hsd_model import BIT_POSITIONS, DMAX, amplitudes, cmul, cmul_conj, dist1, fits, sat, zigzag

# CONSTANTS
MOMENT_FRAC = 16  # fraction bits of tau, rho, the means and the variances
INDEX_MAX = 127  # table index, in eighths of a natural LLR unit
VARIANCE_MIN = 64  # 2^-10 squared lattice steps
WEIGHT_MAX = (1 << 40) - 1
DELTA_MIN = 1 << 20  # the zero-diagonal threshold of QR
RTILDE_WIDTH = 20
YTILDE_WIDTH = 28

# Widths of the exact quantities, two's complement unless listed in UNSIGNED
WIDTHS = {
    "tau": 18,
    "rho": 17,
    "mu": 20,
    "square": 24,
    "mean": 21,
    "variance": 25,
    "weight": 40,
    "gram": 37,
    "gram_diag": 36,
    "matched": 46,
    "prior": 45,
    "delta": 41,
    "root": 21,
    "numerator": 38,
    "alpha": 36,
    "rhs": 47,
    "beta": 47,
    "choice": 52,
    "center": 30,
}
UNSIGNED = {"rho", "mu", "square", "variance", "weight", "gram_diag", "delta", "root", "alpha"}

# TABLES


def generate_tables():
    # Generator of the committed tables below, the only place with floating point
    tanh = []
    sech2 = []
    for index in range(INDEX_MAX + 1):
        x = index / 16.0
        tanh.append(int(math.floor(math.tanh(x) * (1 << MOMENT_FRAC) + 0.5)))
        sech2.append(int(math.floor((1 << MOMENT_FRAC) / math.cosh(x) ** 2 + 0.5)))
    return tanh, sech2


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
        # A value before a saturation that should never act, recorded but not checked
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
    # Complex mean and floored complex variance of one level's symbol from its Qm a priori bytes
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


def recip(value):
    # Normalized reciprocal as QR forms M_k: 2^(b + 17) // value, a value in (2^17, 2^18]
    bits = value.bit_length()
    return (1 << (bits + 17)) // value, bits


def prior_weight(variance, nv_m, nv_e, sh, record=_NO_RECORD):
    # g = sigma^2 2^(2 sh) / v in squared yh units per squared lattice step
    mult, bits = recip(variance)
    product = max(1, nv_m) * mult
    shift = nv_e + 2 * sh - bits - 1
    if shift >= 0:
        weight = product << shift
    else:
        weight = (product + (1 << (-shift - 1))) >> -shift
    return record.check("weight", min(WEIGHT_MAX, weight))


# COST TABLES


def cost_tables(costs, prefer, qm, layers):
    # cI_k and cQ_k per level, indexed like amplitudes()
    side = 1 << (qm // 2)
    in_phase = []
    quadrature = []
    for k in range(layers):
        tables = ([0] * side, [0] * side)
        for q in range(qm):
            b = k * qm + q
            for position in BIT_POSITIONS[qm][q][1 - prefer[b]]:
                tables[q % 2][position] += costs[b]
        in_phase.append(tables[0])
        quadrature.append(tables[1])
    return in_phase, quadrature


# LOOK-AHEAD DESCENT


@dataclass
class Lookahead:
    path: list  # (t, u) by level, the leaf at level 0
    centers: list  # Euclidean center e_k along the path
    peds: list  # partial distance with costs, PED_0 to PED_(L-1)
    means: list
    variances: list
    weights: list
    alpha: list  # curvature of each level, None at level 0
    beta: list  # linear term of each level along the path, None at level 0


def group_products(qr, record=_NO_RECORD):
    # P = R^H R, upper triangle, from R alone
    size = qr.layers
    gram = [[None] * size for _ in range(size)]
    for k in range(size):
        for j in range(k, size):
            re = im = 0
            for i in range(k + 1):
                p = cmul_conj(qr.R[i][k], qr.R[i][j])
                re += p[0]
                im += p[1]
            if j == k:
                assert im == 0
                record.check("gram_diag", re)
            record.check_pair("gram", (re, im))
            gram[k][j] = (re, im)
    return gram


def _choose(alpha, beta, costs, amps, record):
    # Amplitude of smallest alpha t^2 - 2 beta t + 2^16 c(t), ties to the smaller amplitude
    best = None
    pick = None
    for n, t in enumerate(amps):
        value = record.check("choice", alpha * t * t - 2 * beta * t + (costs[n] << 16))
        if best is None or value < best:
            best, pick = value, t
    return pick


def _leaf(e, r, amps, cost_i, cost_q):
    # The leaf processor's choice: smallest A + cI and B + cQ, ties to the earlier amplitude in zigzag order
    side = len(amps)
    pick = []
    for x, costs in ((e[0], cost_i), (e[1], cost_q)):
        order = zigzag(x, r, side)
        full = [dist1(x, r, a) + costs[amps.index(a)] for a in order]
        pick.append(order[full.index(min(full))])
    return tuple(pick)


def lookahead(qr, rot, qm, la_levels, frac_a, costs, prefer, record=_NO_RECORD):
    # la_levels, costs and prefer are per bit, indexed by level as in the search
    size = qr.layers
    amps = amplitudes(qm)
    cost_i, cost_q = cost_tables(costs, prefer, qm, size)

    # Priors of every level
    means = []
    variances = []
    weights = []
    for k in range(size):
        mean, variance = level_moments(la_levels[k * qm:(k + 1) * qm], frac_a, qm, record)
        means.append(mean)
        variances.append(variance)
        weights.append(prior_weight(variance, rot.nv_m, rot.nv_e, qr.sh, record))

    # Group products and matched filter
    gram = group_products(qr, record)
    matched = []
    for k in range(size):
        re = im = 0
        for i in range(k + 1):
            p = cmul_conj(qr.R[i][k], rot.yh[i])
            re += p[0]
            im += p[1]
        matched.append(record.check_pair("matched", (re, im)))

    # Augmented rows for the levels below the root, look-ahead terms for the levels above the leaf
    rt = [[(0, 0)] * size for _ in range(size)]
    yt = [(0, 0)] * size
    alpha = [None] * size
    numer = [[None] * size for _ in range(size)]
    omega = [None] * size
    for k in range(size):
        taken = sum(rt[i][k][0] ** 2 + rt[i][k][1] ** 2 for i in range(k))
        for j in range(k + 1, size):
            re, im = gram[k][j]
            for i in range(k):
                p = cmul_conj(rt[i][k], rt[i][j])
                re -= p[0]
                im -= p[1]
            numer[k][j] = record.check_pair("numerator", (re, im))
        re, im = matched[k]
        for i in range(k):
            p = cmul_conj(rt[i][k], yt[i])
            re -= p[0]
            im -= p[1]
        omega[k] = record.check_pair("rhs", (re, im))
        if k >= 1:
            alpha[k] = record.check("alpha", max(0, gram[k][k][0] - taken))
        if k == size - 1:
            break

        delta = record.check("delta", max(DELTA_MIN, gram[k][k][0] + weights[k] - taken))
        root = record.check("root", isqrt(delta))
        mult, bits = recip(root)
        half = 1 << (bits + 16)
        for j in range(k + 1, size):
            raw = [(part * mult + half) >> (bits + 17) for part in numer[k][j]]
            record.note("rtilde", max(map(abs, raw)))
            rt[k][j] = tuple(sat(part, RTILDE_WIDTH) for part in raw)
        prior = record.check_pair("prior", tuple((weights[k] * part + (1 << 15)) >> 16 for part in means[k]))
        total = record.check_pair("rhs", (omega[k][0] + prior[0], omega[k][1] + prior[1]))
        raw = [(part * mult + half) >> (bits + 17) for part in total]
        record.note("ytilde", max(map(abs, raw)))
        yt[k] = tuple(sat(part, YTILDE_WIDTH) for part in raw)

    # Descent from the root, one choice per dimension
    path = [None] * size
    beta = [None] * size
    for k in range(size - 1, 0, -1):
        re, im = omega[k]
        for j in range(k + 1, size):
            p = cmul(numer[k][j], path[j])
            re -= p[0]
            im -= p[1]
        beta[k] = record.check_pair("beta", (re, im))
        path[k] = (_choose(alpha[k], re, cost_i[k], amps, record), _choose(alpha[k], im, cost_q[k], amps, record))

    # Leaf, centers and partial distances along the path
    centers = [None] * size
    peds = [0] * (size + 1)
    for k in range(size - 1, -1, -1):
        e_re, e_im = rot.yh[k]
        for j in range(k + 1, size):
            p = cmul(qr.R[k][j], path[j])
            e_re -= p[0]
            e_im -= p[1]
        centers[k] = record.check_pair("center", (e_re, e_im))
        r = qr.R[k][k][0]
        if k == 0:
            path[0] = _leaf(centers[0], r, amps, cost_i[0], cost_q[0])
        t, u = path[k]
        cost = cost_i[k][amps.index(t)] + cost_q[k][amps.index(u)]
        peds[k] = min(DMAX, peds[k + 1] + dist1(e_re, r, t) + dist1(e_im, r, u) + cost)
    return Lookahead(path, centers, peds[:size], means, variances, weights, alpha, beta)


def lookahead_path(qr, rot, qm, la_levels, frac_a, costs, prefer):
    return lookahead(qr, rot, qm, la_levels, frac_a, costs, prefer).path
