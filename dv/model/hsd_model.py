from collections import namedtuple
from dataclasses import dataclass, field
from math import isqrt

import numpy as np

# CONSTANTS
DMAX = (1 << 32) - 1
NODE_LIMIT = (1 << 18) - 1
ZERO_DIAG_MIN = 1 << 20
W_FRAC = 17
NUM_ANT = 4
LLR_MAX = 127
ML_POINTS_MAX = 1 << 16  # largest lattice that the exhaustive modes enumerate

ORDER_NATURAL = 0
ORDER_SORTED = 1
ORDER_MIN_RESIDUAL = 2

RADIUS_NONE = 0
RADIUS_FIXED = 1
RADIUS_ONE_SPHERE_S1 = 2
RADIUS_ONE_SPHERE_S2 = 3
RADIUS_PER_LAYER_S1 = 4
RADIUS_PER_LAYER_S2 = 5
RADIUS_TWO_PER_LAYER_S1 = 6
RADIUS_TWO_PER_LAYER_S2 = 7
RADIUS_CODES = range(8)
SPHERES_MAX = 8
LA_MAX = 127  # a priori bytes, -128 read as -127
COST_MAX = (1 << 24) - 1
LD_MAX = 2047  # magnitude of the a posteriori LLR of a soft RE

# CONSTELLATION
# Amplitude of one dimension, indexed by its bits (b0 b2 b4 b6) with b0 as the MSB
AMP_TABLE = {
    2: [1, -1],
    4: [1, 3, -1, -3],
    6: [3, 1, 5, 7, -3, -1, -5, -7],
    8: [5, 7, 3, 1, 11, 9, 13, 15, -5, -7, -3, -1, -11, -9, -13, -15],
}
AMP_INDEX = {qm: {amp: index for index, amp in enumerate(table)} for qm, table in AMP_TABLE.items()}
NORM = {2: 2, 4: 10, 6: 42, 8: 170}  # mean symbol energy of the odd lattice


def amplitudes(qm):
    side = 1 << (qm // 2)
    return list(range(-(side - 1), side, 2))


def symbol_bits(qm, t, u):
    half = qm // 2
    index_t = AMP_INDEX[qm][t]
    index_u = AMP_INDEX[qm][u]
    bits = [0] * qm
    for i in range(half):
        bits[2 * i] = (index_t >> (half - 1 - i)) & 1
        bits[2 * i + 1] = (index_u >> (half - 1 - i)) & 1
    return bits


def amp_of_bits(qm, bits):
    half = qm // 2
    index_t = 0
    index_u = 0
    for i in range(half):
        index_t = (index_t << 1) | (bits[2 * i] & 1)
        index_u = (index_u << 1) | (bits[2 * i + 1] & 1)
    return AMP_TABLE[qm][index_t], AMP_TABLE[qm][index_u]


def _dimension_bit_sets(qm):
    # For dimension bit i: the amplitudes whose bit is 0 and those whose bit is 1
    half = qm // 2
    sets = []
    for i in range(half):
        zero = [a for a in amplitudes(qm) if not (AMP_INDEX[qm][a] >> (half - 1 - i)) & 1]
        one = [a for a in amplitudes(qm) if (AMP_INDEX[qm][a] >> (half - 1 - i)) & 1]
        sets.append((zero, one))
    return sets


BIT_SETS = {qm: _dimension_bit_sets(qm) for qm in AMP_TABLE}

# Per coded bit q: positions in amplitudes() of the amplitudes whose dimension bit is 0 and 1
BIT_POSITIONS = {qm: [tuple([amplitudes(qm).index(a) for a in part] for part in BIT_SETS[qm][q // 2])
                      for q in range(qm)] for qm in AMP_TABLE}
SYMBOL_BITS = {qm: {(t, u): tuple(symbol_bits(qm, t, u)) for t in amplitudes(qm) for u in amplitudes(qm)}
               for qm in AMP_TABLE}

# INTEGER HELPERS


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def cmul(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


def cmul_conj(a, b):
    # conj(a) b
    return a[0] * b[0] + a[1] * b[1], a[0] * b[1] - a[1] * b[0]


def _scale_round(value, mult, bits):
    return sat((value * mult + (1 << (bits + 16))) >> (bits + 17), 20)


def nv_field(sigma2):
    # Noise field: nv_e in 15:12, nv_m in 11:0
    value = max(1, int(round(sigma2)))
    exponent = max(0, value.bit_length() - 12)
    mantissa = (value + (1 << exponent >> 1)) >> exponent if exponent else value
    if mantissa > 4095:
        exponent += 1
        mantissa = (value + (1 << exponent >> 1)) >> exponent
    if exponent > 15:
        exponent, mantissa = 15, 4095
    return (exponent << 12) | mantissa


def nv_sigma2(nv):
    mantissa = nv & 0xFFF
    return max(1, mantissa) * (1 << (nv >> 12))


# QR


@dataclass
class QrResult:
    layers: int
    sh: int
    order: list
    zdiag: list
    R: list
    W: list
    D: list
    diag_recip: list = field(default_factory=list)  # M_k, 0 on a zero diagonal


def qr_group(H, layers, order_mode, qm=None, pilot=None, fixed_order=None):
    # fixed_order, a list of layers by level, overrides the ordering mode
    if order_mode == ORDER_MIN_RESIDUAL and fixed_order is None:
        from hsd_order import min_residual_order
        fixed_order = min_residual_order(H, layers, qm, pilot)
    elif order_mode not in (ORDER_NATURAL, ORDER_SORTED, ORDER_MIN_RESIDUAL):
        raise ValueError(f"order mode {order_mode} is not defined")
    size = layers

    # Normalization
    peak = max(abs(H[a][l][p]) for a in range(NUM_ANT) for l in range(size) for p in (0, 1))
    sh = 0
    if 0 < peak < (1 << 15):
        while (peak << sh) < (1 << 15):
            sh += 1
    hn = [[(H[a][l][0] << sh, H[a][l][1] << sh) for l in range(size)] for a in range(NUM_ANT)]

    # Gram matrix
    gram = [[None] * size for _ in range(size)]
    for i in range(size):
        for j in range(size):
            re = im = 0
            for a in range(NUM_ANT):
                p = cmul_conj(hn[a][i], hn[a][j])
                re += p[0]
                im += p[1]
            assert fits(re, 37) and fits(im, 37)
            gram[i][j] = (re, im)

    # Cholesky rows, columns keyed by layer
    order = []
    row_by_layer = []
    w_rows = []
    diag = []
    recips = []
    zdiag = []
    d_values = []
    remaining = list(range(size))
    for k in range(size):
        def schur(c):
            return gram[c][c][0] - sum(row_by_layer[i][c][0] ** 2 + row_by_layer[i][c][1] ** 2 for i in range(k))

        if fixed_order is not None:
            layer = fixed_order[k]
        elif order_mode == ORDER_SORTED:
            layer = min(remaining, key=lambda c: (schur(c), c))
        else:
            layer = k
        remaining.remove(layer)
        order.append(layer)
        d_k = schur(layer)
        d_values.append(d_k)

        row = {c: (0, 0) for c in range(size)}
        w_row = [(0, 0)] * NUM_ANT
        if d_k < ZERO_DIAG_MIN:
            zdiag.append(True)
            diag.append(0)
            recips.append(0)
        else:
            zdiag.append(False)
            r_kk = isqrt(d_k)
            bits = r_kk.bit_length()
            mult = (1 << (bits + 17)) // r_kk
            diag.append(r_kk)
            recips.append(mult)
            for c in remaining:
                n_re, n_im = gram[layer][c]
                for i in range(k):
                    p = cmul_conj(row_by_layer[i][layer], row_by_layer[i][c])
                    n_re -= p[0]
                    n_im -= p[1]
                row[c] = (_scale_round(n_re, mult, bits), _scale_round(n_im, mult, bits))
            w_row = []
            for a in range(NUM_ANT):
                v_re = hn[a][layer][0] << W_FRAC
                v_im = -hn[a][layer][1] << W_FRAC
                for i in range(k):
                    p = cmul_conj(row_by_layer[i][layer], w_rows[i][a])
                    v_re -= p[0]
                    v_im -= p[1]
                w_row.append((_scale_round(v_re, mult, bits), _scale_round(v_im, mult, bits)))
        row_by_layer.append(row)
        w_rows.append(w_row)

    # Level-indexed R
    r_mat = [[(0, 0)] * size for _ in range(size)]
    for k in range(size):
        r_mat[k][k] = (diag[k], 0)
        for j in range(k + 1, size):
            r_mat[k][j] = row_by_layer[k][order[j]]
    return QrResult(size, sh, order, zdiag, r_mat, w_rows, d_values, recips)


# SLICE, ZIGZAG AND DISTANCES


def slice_amp(x, r, side):
    if r == 0:
        return side - 1 if x > 0 else -(side - 1)

    # Thresholds r T below x, counted in closed form
    above = x + r * (side - 2)
    count = 0 if above <= 0 else min(side - 1, (above + 2 * r - 1) // (2 * r))
    return -(side - 1) + 2 * count


def zigzag(x, r, side):
    first = slice_amp(x, r, side)
    seq = [first]
    lo = hi = first
    top = side - 1
    while len(seq) < side:
        if lo - 2 < -top:
            hi += 2
            seq.append(hi)
        elif hi + 2 > top:
            lo -= 2
            seq.append(lo)
        elif 2 * x <= r * (lo + hi):
            lo -= 2
            seq.append(lo)
        else:
            hi += 2
            seq.append(hi)
    return seq


def dist1(x, r, amp):
    d = x - r * amp
    return min(DMAX, (d * d) >> 16)


def increment(e, r, t, u):
    return min(DMAX, dist1(e[0], r, t) + dist1(e[1], r, u))


# ROTATION


@dataclass
class RotResult:
    yh: list
    babai: list
    e: list
    ped: list
    invn: int
    lsh: int
    rclip: int
    nv_m: int = 0
    nv_e: int = 0


def _center(qr, yh, syms, k):
    e_re, e_im = yh[k]
    for j in range(k + 1, qr.layers):
        p = cmul(qr.R[k][j], syms[j])
        e_re -= p[0]
        e_im -= p[1]
    assert fits(e_re, 30) and fits(e_im, 30), "center numerator exceeds 30 bits"
    return e_re, e_im


def rotate(qr, y, nv, qm, frac, clip):
    size = qr.layers
    side = 1 << (qm // 2)
    sh = qr.sh

    # Rotated vector
    yh = []
    for k in range(size):
        s_re = s_im = 0
        for a in range(NUM_ANT):
            p = cmul(qr.W[k][a], y[a])
            s_re += p[0]
            s_im += p[1]
        yh.append((sat(((s_re << sh) + (1 << 16)) >> 17, 26), sat(((s_im << sh) + (1 << 16)) >> 17, 26)))

    # First descent
    syms = [None] * size
    centers = [None] * size
    peds = [0] * (size + 1)
    for k in range(size - 1, -1, -1):
        e = _center(qr, yh, syms, k)
        r = qr.R[k][k][0]
        t = slice_amp(e[0], r, side)
        u = slice_amp(e[1], r, side)
        syms[k] = (t, u)
        centers[k] = e
        peds[k] = min(DMAX, peds[k + 1] + increment(e, r, t, u))

    # LLR scale and clip radius
    nv_e = (nv >> 12) & 0xF
    nv_m = nv & 0xFFF
    if nv_m == 0:
        nv_m = 1
    bn = nv_m.bit_length()
    invn = (1 << (16 + bn)) // nv_m
    lsh = 2 * sh + nv_e + bn - frac
    rclip = max(1, min(DMAX, (clip * nv_m * (1 << (nv_e + 2 * sh))) >> (16 + frac)))
    return RotResult(yh, syms, centers, peds[:size], invn, lsh, rclip, nv_m, nv_e)


def point_distance(qr, rot, syms):
    total = 0
    for k in range(qr.layers - 1, -1, -1):
        e = _center(qr, rot.yh, syms, k)
        total = min(DMAX, total + increment(e, qr.R[k][k][0], *syms[k]))
    return total


# A PRIORI COSTS


def read_apriori(byte):
    # -128 is read as -127, which keeps the costs and the alignment symmetric
    if not -128 <= byte <= 127:
        raise ValueError(f"a priori byte {byte} outside -128..127")
    return max(-LA_MAX, int(byte))


def apriori_cost(la, qr, rot, frac_a):
    # |L_A| in metric units, rounded, with the noise variance and group exponent of the RE
    shift = 16 + frac_a
    value = abs(read_apriori(la)) * rot.nv_m << (rot.nv_e + 2 * qr.sh)
    return min(COST_MAX, (value + (1 << (shift - 1))) >> shift)


def preferred_bit(la):
    return 1 if la < 0 else 0


def to_levels(qr, values, qm):
    # Output order (layers in original order) to bits indexed by level
    return [values[qr.order[k] * qm + q] for k in range(qr.layers) for q in range(qm)]


def from_levels(qr, values, qm):
    level_of = {layer: k for k, layer in enumerate(qr.order)}
    return [values[level_of[layer] * qm + q] for layer in range(qr.layers) for q in range(qm)]


def apriori_inputs(qr, rot, la, qm, frac_a):
    # A priori bytes in output order to the values, costs and preferred bits by level
    if len(la) != qr.layers * qm:
        raise ValueError(f"{len(la)} a priori bytes for {qr.layers * qm} bits")
    la_level = [read_apriori(v) for v in to_levels(qr, list(la), qm)]
    costs = [apriori_cost(v, qr, rot, frac_a) for v in la_level]
    prefer = [preferred_bit(v) for v in la_level]
    return la_level, costs, prefer


def cost_tables(costs, prefer, qm, layers):
    # Per level, the a priori cost of every amplitude of each dimension, in the order of amplitudes()
    side = 1 << (qm // 2)
    in_phase = []
    quadrature = []
    for k in range(layers):
        tables = ([0] * side, [0] * side)
        for q in range(qm):
            b = k * qm + q
            table = tables[q % 2]
            for position in BIT_POSITIONS[qm][q][1 - prefer[b]]:
                table[position] += costs[b]
        in_phase.append(tables[0])
        quadrature.append(tables[1])
    return in_phase, quadrature


def first_descent(qr, rot, qm, la_level, frac_a, costs, prefer):
    # Slice descent of a soft RE, one symbol per level: the slice of every level above the leaf and the soft
    # leaf. The block gives a soft RE at L >= 2 the look-ahead path instead (hsd_lookahead.first_path).
    del la_level, frac_a
    side = 1 << (qm // 2)
    amps = amplitudes(qm)
    cost_i, cost_q = cost_tables(costs, prefer, qm, qr.layers)
    path = [None] * qr.layers
    for k in range(qr.layers - 1, 0, -1):
        e = _center(qr, rot.yh, path, k)
        r = qr.R[k][k][0]
        path[k] = (slice_amp(e[0], r, side), slice_amp(e[1], r, side))
    e = _center(qr, rot.yh, path, 0)
    path[0] = _leaf_choice(e, qr.R[0][0][0], amps, cost_i[0], cost_q[0]).sym
    return path


# SEARCH

Turn = namedtuple("Turn", "level rule sym ped cleared_cols cleared_rows skipped")


@dataclass
class SearchResult:
    nodes: int
    ending: str
    d_ml: int
    ml_bits: list
    lam: list
    trace: list
    grant: int = NODE_LIMIT
    rho: list = field(default_factory=lambda: [DMAX] * SPHERES_MAX)
    armed: list = field(default_factory=lambda: [False] * SPHERES_MAX)
    tail: bool = False  # counted a node past the average budget


def sphere_of_bits(radius_mode, layers, qm):
    # Sphere of every coded bit, bits indexed by level; None without an adaptive radius
    if radius_mode not in RADIUS_CODES:
        raise ValueError(f"radius mode {radius_mode} is not defined")
    nbits = layers * qm
    if radius_mode <= RADIUS_FIXED:
        return None
    if radius_mode <= RADIUS_ONE_SPHERE_S2:
        return [0] * nbits
    if radius_mode <= RADIUS_PER_LAYER_S2:
        return [b // qm for b in range(nbits)]
    return [2 * (b // qm) + (b % qm) % 2 for b in range(nbits)]


def radius_scheme(radius_mode):
    return 1 if radius_mode % 2 == 0 else 2


def clipped_lam(lam, d_ml, rclip, radius_mode, rho, spheres, ml=None, costs=None, prefer=None):
    # lam' of every bit. With costs the clip acts on the extrinsic LLR, so a bound moves up by a_b where the ML
    # bit is the preferred bit and down, never below D, where it is not.
    if radius_mode == RADIUS_NONE:
        return list(lam)
    if costs is None:
        limit = min(DMAX, d_ml + rclip)
        if spheres is None:
            return [v if v < limit else limit for v in lam]
        out = []
        for b, v in enumerate(lam):
            bound = min(limit, d_ml + rho[spheres[b]])
            out.append(v if v < bound else bound)
        return out

    out = []
    for b, v in enumerate(lam):
        a = costs[b]
        agree = ml[b] == prefer[b]
        bound = d_ml + rclip + a if agree else d_ml + max(0, rclip - a)
        if spheres is not None:
            radius = rho[spheres[b]]
            sphere = d_ml + radius + a if agree else d_ml + max(0, radius - a)
            if sphere < bound:
                bound = sphere
        if bound > DMAX:
            bound = DMAX
        out.append(v if v < bound else bound)
    return out


def _threshold_table(values, half, ml_pattern):
    # Largest value over the dimension bits where a pattern differs from the ML pattern, 0 where none differs
    table = [0] * (1 << half)
    for diff in range(1, 1 << half):
        low = diff & -diff
        value = values[half - low.bit_length()]
        rest = table[diff ^ low]
        table[diff] = value if value > rest else rest
    return [table[pattern ^ ml_pattern] for pattern in range(1 << half)]


def _zigzag_positions(x, r, amps):
    # Zigzag order as positions in amplitudes(): a stable sort by distance, ties to the lower amplitude
    side = len(amps)
    if r == 0:
        return list(range(side - 1, -1, -1)) if x > 0 else list(range(side))
    dist = [abs(x - r * t) for t in amps]
    return sorted(range(side), key=dist.__getitem__)


class _Level:
    # Columns are the in-phase amplitudes in zigzag order, rows the quadrature ones
    __slots__ = ("above", "zi", "zq", "az", "bz", "ca", "cb", "col_cost", "col_cost_from", "row_cost", "scan",
                 "col_pattern", "row_pattern", "count", "excluded", "cols", "rows", "ready", "version", "base")

    def __init__(self, e, r, amps, patterns, above, cost_i=None, cost_q=None, excluded=None, tight=True):
        self.above = above
        side = len(amps)
        x, y = e
        col_order = _zigzag_positions(x, r, amps)
        row_order = _zigzag_positions(y, r, amps)
        self.zi = [amps[n] for n in col_order]
        self.zq = [amps[n] for n in row_order]

        # A and B stay unsaturated here, the increment saturates their sum
        self.az = [((x - r * t) ** 2) >> 16 for t in self.zi]
        self.bz = [((y - r * u) ** 2) >> 16 for u in self.zq]
        self.col_pattern = [patterns[n] for n in col_order]
        self.row_pattern = [patterns[n] for n in row_order]

        # A priori cost of each column and row, and the cost parts of their lower bounds
        zeros = [0] * side
        self.ca = zeros if cost_i is None else [cost_i[n] for n in col_order]
        self.cb = zeros if cost_q is None else [cost_q[n] for n in row_order]
        if tight:
            cheapest = [0] * side
            low = DMAX
            for j in range(side - 1, -1, -1):
                low = min(low, self.cb[j])
                cheapest[j] = low
            self.col_cost, self.col_cost_from, self.row_cost = self.ca, cheapest, self.cb
        else:
            self.col_cost = self.col_cost_from = self.row_cost = zeros
        self.scan = any(self.col_cost)  # a row bound needs the cheapest column that still holds the row

        # The slice is out as soon as the level starts, or the symbol of the first descent on its own levels
        if excluded is None:
            self.count = [1] + [0] * (side - 1)
            self.excluded = (-1, -1)
        else:
            self.count = [0] * side
            self.excluded = (col_order.index(amps.index(excluded[0])), row_order.index(amps.index(excluded[1])))
        self.cols = list(range(side))
        self.rows = list(range(side))
        self.ready = None
        self.version = -1
        self.base = 0

    def full(self, i, j):
        return min(DMAX, self.above + self.az[i] + self.bz[j] + self.ca[i] + self.cb[j])

    def slice(self):
        return (self.zi[0], self.zq[0]), self.full(0, 0)

    def select(self, col_table, row_table):
        # One selection: clear the flags whose lower bound cannot give an update, take the smallest increment left.
        # A kept bound lies below a threshold, so below DMAX, and its sums need no saturation.
        count = self.count
        az = self.az
        bz = self.bz
        above = self.above
        low = self.base - above
        side = len(count)
        ex_i, ex_j = self.excluded
        best = best_i = best_j = -1

        # Column minima, passing over the excluded symbol
        col_pattern = self.col_pattern
        col_cost = self.col_cost
        col_cost_from = self.col_cost_from
        kept = []
        for i in self.cols:
            j = count[i]
            if i == ex_i and j == ex_j:
                j += 1
            if j < side:
                v = az[i] + bz[j]
                bound = v + col_cost[i] + col_cost_from[j]
                if bound < low or bound + above < col_table[col_pattern[i]]:
                    kept.append(i)
                    if best_i < 0 or v < best:
                        best, best_i, best_j = v, i, j
        cleared_cols = len(self.cols) - len(kept)
        self.cols = kept

        # Row minima, each in the first column that has not passed the row
        row_pattern = self.row_pattern
        row_cost = self.row_cost
        scan = self.scan
        kept = []
        for j in self.rows:
            first = -1
            cheapest = 0
            for i in range(side):
                if count[i] <= j and (i != ex_i or j != ex_j):
                    if first < 0:
                        first = i
                        cheapest = col_cost[i]
                        if not scan:
                            break
                    elif col_cost[i] < cheapest:
                        cheapest = col_cost[i]
            if first >= 0:
                v = az[first] + bz[j]
                bound = v + row_cost[j] + cheapest
                if bound < low or bound + above < row_table[row_pattern[j]]:
                    kept.append(j)
                    if best_i < 0 or v < best or (v == best and first < best_i):
                        best, best_i, best_j = v, first, j
        cleared_rows = len(self.rows) - len(kept)
        self.rows = kept

        if best_i < 0:
            self.ready = None
            return cleared_cols, cleared_rows, 0

        # Symbols passed over in the chosen column, the excluded one not counted
        skipped = best_j - count[best_i]
        if best_i == ex_i and count[best_i] <= ex_j < best_j:
            skipped -= 1
        count[best_i] = best_j + 1
        self.ready = (best_i, best_j, self.full(best_i, best_j))
        return cleared_cols, cleared_rows, skipped


Leaf = namedtuple("Leaf", "sym full_a full_b n_t n_u")


def _leaf_choice(e, r, amps, cost_i=None, cost_q=None):
    # Per dimension the amplitude of smallest A + cost, ties to the earlier one in zigzag order
    x, y = e
    full_a = [min(DMAX, ((x - r * t) ** 2) >> 16) for t in amps]
    full_b = [min(DMAX, ((y - r * u) ** 2) >> 16) for u in amps]
    if cost_i is None:
        # The slice is the first amplitude in zigzag order and has the smallest A
        side = len(amps)
        n_t = amps.index(slice_amp(x, r, side))
        n_u = amps.index(slice_amp(y, r, side))
    else:
        full_a = [a + c for a, c in zip(full_a, cost_i)]
        full_b = [b + c for b, c in zip(full_b, cost_q)]
        n_t = min(_zigzag_positions(x, r, amps), key=full_a.__getitem__)
        n_u = min(_zigzag_positions(y, r, amps), key=full_b.__getitem__)
    return Leaf((amps[n_t], amps[n_u]), full_a, full_b, n_t, n_u)


def search(qr, rot, qm, radius_mode, node_limit=None, avg=None, switch_leaves=False, costs=None, prefer=None,
           first_path=None, extrinsic=True, tight=True, seed=None):
    # avg is the average budget A of a budgeted RE, which starts its tail at node A + 1; None never does.
    # switch_leaves also tests the tail's leaves with D alone, only to show that the node order does not change.
    # costs and prefer hold the a priori cost and preferred bit of every bit by level, None for a hard RE, and
    # extrinsic moves the radius with the costs. first_path, one symbol per level, replaces the first descent.
    # tight=False bounds columns and rows by their Euclidean part alone, and seed, a path by level, starts as the
    # ML point with no counter distance reached; both are study options that the detector does not have.
    size = qr.layers
    half = qm // 2
    nbits = size * qm
    grant = NODE_LIMIT if node_limit is None else node_limit
    if grant < size or grant > NODE_LIMIT:
        raise ValueError(f"grant {grant} outside {size}..{NODE_LIMIT}")
    spheres = sphere_of_bits(radius_mode, size, qm)
    used = sorted(set(spheres)) if spheres is not None else []
    scheme = radius_scheme(radius_mode)
    amps = amplitudes(qm)
    index = AMP_INDEX[qm]
    patterns = [index[a] for a in amps]
    bits_of = SYMBOL_BITS[qm]
    diag = [qr.R[k][k][0] for k in range(size)]
    rclip = rot.rclip
    if costs is None:
        cost_i = cost_q = [None] * size
        shifts = None
    else:
        cost_i, cost_q = cost_tables(costs, prefer, qm, size)
        shifts = costs if extrinsic else None

    # Search state
    d_ml = DMAX
    ml = [0] * nbits
    lam = [DMAX] * nbits
    rho = [DMAX] * SPHERES_MAX
    armed = [False] * SPHERES_MAX
    seeded = seed is not None
    if seeded:
        d_ml = path_metric(qr, rot, seed, cost_i, cost_q, amps)
        ml = [bit for sym in seed for bit in bits_of[tuple(sym)]]
    version = 0
    lamp = [DMAX] * nbits
    usual = [DMAX] * nbits  # lam' without the tail switch, for the leaf level
    below = [0] + [DMAX] * size  # largest lam' over the levels under each level

    path = [None] * size
    path_bits = [None] * size
    path_pattern = [None] * size
    peds = [0] * (size + 1)
    levels = [None] * size

    # Per level: largest differing lam' by column and row pattern, rebuilt when lam' or m of the level changes
    level_version = [0] * size
    table_version = [-1] * size
    col_tables = [None] * size
    row_tables = [None] * size

    def tables(k):
        if table_version[k] != level_version[k]:
            offset = k * qm
            col_ml = row_ml = 0
            for i in range(half):
                col_ml = (col_ml << 1) | ml[offset + 2 * i]
                row_ml = (row_ml << 1) | ml[offset + 2 * i + 1]
            col_tables[k] = _threshold_table(lamp[offset:offset + qm:2], half, col_ml)
            row_tables[k] = _threshold_table(lamp[offset + 1:offset + qm:2], half, row_ml)
            table_version[k] = level_version[k]
        return col_tables[k], row_tables[k]

    def base_of(k):
        # Largest lam' over the levels under k and the differing path bits above it
        base = below[k]
        for j in range(k + 1, size):
            col_table, row_table = tables(j)
            col, row = path_pattern[j]
            if col_table[col] > base:
                base = col_table[col]
            if row_table[row] > base:
                base = row_table[row]
        return base

    def enter(k, sym, ped):
        path[k] = sym
        path_bits[k] = bits_of[sym]
        path_pattern[k] = (index[sym[0]], index[sym[1]])
        peds[k] = ped

    def refresh(lamp_old, m_old, d_ml, tail):
        # New lam' after a leaf or the switch, and the levels whose thresholds change with it
        usual = clipped_lam(lam, d_ml, rclip, radius_mode, rho, spheres, ml, shifts, prefer)
        lamp = [v if v < d_ml else d_ml for v in usual] if tail else usual
        for k in range(size):
            part = lamp[k * qm:(k + 1) * qm]
            if part != lamp_old[k * qm:(k + 1) * qm] or ml[k * qm:(k + 1) * qm] != m_old[k * qm:(k + 1) * qm]:
                level_version[k] += 1
            top = max(part)
            below[k + 1] = top if top > below[k] else below[k]
        return lamp, usual

    def leaf_passes(ped):
        # Usual test over every leaf bit and the differing bits of the path
        for q in range(qm):
            if ped < usual[q]:
                return True
        for j in range(1, size):
            offset = j * qm
            for q, bit in enumerate(path_bits[j]):
                if bit != ml[offset + q] and ped < usual[offset + q]:
                    return True
        return False

    if seeded:
        lamp, usual = refresh(lamp, [0] * nbits, d_ml, False)

    # Initial state from the first descent, or from the given path with its symbols left out
    for k in range(size - 1, 0, -1):
        e = _center(qr, rot.yh, path, k)
        excluded = None if first_path is None else tuple(first_path[k])
        level = _Level(e, diag[k], amps, patterns, peds[k + 1], cost_i[k], cost_q[k], excluded, tight)
        if excluded is None:
            sym, ped = level.slice()
        else:
            sym = excluded
            ped = level.full(level.zi.index(sym[0]), level.zq.index(sym[1]))
        levels[k] = level
        enter(k, sym, ped)
    for k in range(size - 1, 0, -1):
        levels[k].base = base_of(k)
        levels[k].version = version
        levels[k].select(*tables(k))
    level = 0
    leaf = _leaf_choice(_center(qr, rot.yh, path, 0), diag[0], amps, cost_i[0], cost_q[0])
    pending = leaf.sym
    pending_index = None
    pending_ped = min(DMAX, peds[1] + leaf.full_a[leaf.n_t] + leaf.full_b[leaf.n_u])
    if costs is None and first_path is None:
        assert path[1:] == rot.babai[1:] and pending == rot.babai[0] and pending_ped == rot.ped[0]

    nodes = size - 1
    trace = []
    append = trace.append
    ending = None

    tail = False
    while True:
        # In the tail every test and selection compares with D alone
        if avg is not None and not tail and nodes >= avg:
            tail = True
            version += 1
            lamp, usual = refresh(lamp, ml, d_ml, tail)

        nodes += 1
        turn_level = level
        turn_sym = pending
        turn_ped = pending_ped
        cleared_cols = cleared_rows = skipped = 0
        move_up = True

        if pending is None:
            rule = "up"
        elif level == 0:
            # Leaf test over every leaf bit and the differing bits of the path, not switched in the tail
            first = nodes == size
            if tail and not switch_leaves:
                passes = first or leaf_passes(pending_ped)
            else:
                passes = first or pending_ped < below[1] or pending_ped < base_of(0)
            if passes:
                rule = "leaf"
                d_old = d_ml
                m_old = list(ml)
                lam_old = list(lam)
                d_ml = _leaf_update(leaf, pending_ped, peds[1], path_bits, d_ml, ml, lam, qm, bits_of,
                                    first and not seeded)
                if spheres is not None:
                    _radius_update(spheres, used, scheme, rho, armed, first, d_old, m_old, lam_old, d_ml, ml, lam)
                version += 1
                lamp, usual = refresh(lamp, m_old, d_ml, tail)
            else:
                rule = "up"
        else:
            # Selection of the next candidate, then the test of this one, both on the thresholds as they stand
            current = levels[level]
            if current.version != version:
                current.base = base_of(level)
                current.version = version
            col_table, row_table = tables(level)
            cleared_cols, cleared_rows, skipped = current.select(col_table, row_table)
            i, j = pending_index
            if (pending_ped < current.base or pending_ped < col_table[current.col_pattern[i]]
                    or pending_ped < row_table[current.row_pattern[j]]):
                rule = "descend"
                move_up = False
                enter(level, pending, pending_ped)
                e = _center(qr, rot.yh, path, level - 1)
                level -= 1
                if level == 0:
                    leaf = _leaf_choice(e, diag[0], amps, cost_i[0], cost_q[0])
                    pending = leaf.sym
                    pending_ped = min(DMAX, pending_ped + leaf.full_a[leaf.n_t] + leaf.full_b[leaf.n_u])
                else:
                    child = _Level(e, diag[level], amps, patterns, pending_ped, cost_i[level], cost_q[level],
                                   None, tight)
                    levels[level] = child
                    pending, pending_ped = child.slice()
                    pending_index = (0, 0)
            else:
                rule = "skip"
                if current.ready is not None:
                    move_up = False
                    i, j, pending_ped = current.ready
                    current.ready = None
                    pending = (current.zi[i], current.zq[j])
                    pending_index = (i, j)

        append(Turn(turn_level, rule, turn_sym, turn_ped, cleared_cols, cleared_rows, skipped))

        # Move up to the ready candidate of the level above
        if move_up:
            if level == size - 1:
                ending = "done"
                break
            level += 1
            path[level] = None
            above = levels[level]
            if above.ready is None:
                pending = pending_index = pending_ped = None
            else:
                i, j, pending_ped = above.ready
                above.ready = None
                pending = (above.zi[i], above.zq[j])
                pending_index = (i, j)

        if nodes == grant:
            ending = "nlim" if node_limit is None else "grant"
            break

    return SearchResult(nodes, ending, d_ml, ml, lam, trace, grant, rho, armed, tail)


def path_metric(qr, rot, syms, cost_i, cost_q, amps):
    # Metric of a whole path by level: Euclidean distance plus the a priori cost of every level
    total = point_distance(qr, rot, syms)
    if cost_i[0] is not None:
        for k, (t, u) in enumerate(syms):
            total += cost_i[k][amps.index(t)] + cost_q[k][amps.index(u)]
    return min(DMAX, total)


def _leaf_update(leaf, d, parent_ped, path_bits, d_ml, ml, lam, qm, bits_of, new_point):
    size = len(path_bits)
    leaf_bits = list(bits_of[leaf.sym])
    for j in range(1, size):
        leaf_bits.extend(path_bits[j])

    # Counter-symbol distances of the leaf level, saturated once on the sum
    full_a = leaf.full_a
    full_b = leaf.full_b
    a_x = full_a[leaf.n_t]
    b_x = full_b[leaf.n_u]
    counter = []
    for q, (zero, one) in enumerate(BIT_POSITIONS[qm]):
        flipped = one if leaf_bits[q] == 0 else zero
        if q % 2 == 0:
            counter.append(min(DMAX, parent_ped + min(map(full_a.__getitem__, flipped)) + b_x))
        else:
            counter.append(min(DMAX, parent_ped + a_x + min(map(full_b.__getitem__, flipped))))

    # The first leaf becomes the ML point even at d = DMAX, so the bits of a saturated RE are the first descent's
    if d < d_ml or new_point:
        for b, bit in enumerate(leaf_bits):
            if bit != ml[b]:
                lam[b] = d_ml
        ml[:] = leaf_bits
        d_ml = d
        for q in range(qm):
            if counter[q] < lam[q]:
                lam[q] = counter[q]
    else:
        for b, bit in enumerate(leaf_bits):
            if bit != ml[b]:
                if d < lam[b]:
                    lam[b] = d
            elif b < qm and counter[b] < lam[b]:
                lam[b] = counter[b]
    return d_ml


def _radius_update(spheres, used, scheme, rho, armed, first, d_old, m_old, lam_old, d_ml, ml, lam):
    if first:
        for s in used:
            armed[s] = True
        return

    # New ML point: the old one is the counter-Babai point of every sphere with a changed bit
    if d_ml < d_old:
        changed = {spheres[b] for b in range(len(ml)) if ml[b] != m_old[b]}
        for s in used:
            if s in changed:
                rho[s] = d_old - d_ml
                armed[s] = False
            elif scheme == 2:
                armed[s] = True
        return

    lowest = {}
    for b, value in enumerate(lam):
        if value < lam_old[b]:
            s = spheres[b]
            if s not in lowest or value < lowest[s]:
                lowest[s] = value
    # A tie at D keeps the sphere armed, because a zero radius would turn every counter distance into a tie
    for s, value in lowest.items():
        if armed[s] and value > d_ml:
            rho[s] = value - d_ml
            armed[s] = False


def tail_status(nodes, avg, unlimited=False):
    # TAIL bit of the status beat
    return int(not unlimited and avg is not None and nodes > avg)


def engine_lam(res, qm, layers, radius_mode):
    # Counter distances of the completion record, bits indexed by level
    spheres = sphere_of_bits(radius_mode, layers, qm)
    if spheres is None:
        return list(res.lam)
    out = []
    for b, value in enumerate(res.lam):
        if value != DMAX:
            value = min(value, res.d_ml + res.rho[spheres[b]])
        out.append(value)
    return out


# LLRS


def llr_magnitude(lam_b, d_ml, rot, clip, radius_mode, rho=DMAX):
    # rho is the radius of the bit's sphere under an adaptive radius
    if lam_b == DMAX:
        return clip
    if radius_mode != RADIUS_NONE:
        lam_b = min(lam_b, d_ml + rot.rclip, d_ml + rho)
    delta = lam_b - d_ml
    assert delta >= 0, "counter distance below the ML distance"
    if delta == 0:
        return 0
    if rot.lsh < 1:
        return clip
    mag = min(clip, (delta * rot.invn + (1 << (rot.lsh - 1))) >> rot.lsh)
    return max(1, mag)


def llrs(qr, rot, res, qm, clip, radius_mode):
    # A result without sphere radii is taken as a completion record, whose lam already holds D + rho
    level_of = {layer: k for k, layer in enumerate(qr.order)}
    spheres = sphere_of_bits(radius_mode, qr.layers, qm)
    radii = getattr(res, "rho", None)
    out = []
    for layer in range(qr.layers):
        k = level_of[layer]
        for q in range(qm):
            b = k * qm + q
            rho = DMAX if spheres is None or radii is None else radii[spheres[b]]
            mag = llr_magnitude(res.lam[b], res.d_ml, rot, clip, radius_mode, rho)
            out.append(-mag if res.ml_bits[b] else mag)
    return out


def output_bits(qr, bits, qm):
    return from_levels(qr, bits, qm)


def posterior_magnitude(delta, rot):
    # |L_D| of a reached bit, unclipped and saturated at LD_MAX
    if delta == 0:
        return 0
    if rot.lsh < 1:
        return LD_MAX
    return max(1, min(LD_MAX, (delta * rot.invn + (1 << (rot.lsh - 1))) >> rot.lsh))


def align_apriori(la, frac, frac_a):
    # L_A with FA fraction bits to F fraction bits, the magnitude rounded half up when bits are dropped
    if frac >= frac_a:
        return la << (frac - frac_a)
    shift = frac_a - frac
    magnitude = (abs(la) + (1 << (shift - 1))) >> shift
    return -magnitude if la < 0 else magnitude


def soft_llr_levels(qr, rot, res, qm, clip, radius_mode, la_level, frac, frac_a, costs, prefer, extrinsic=True):
    # Output LLRs and L_D of a soft RE, bits indexed by level. L_D of a bit that was never reached is None.
    spheres = sphere_of_bits(radius_mode, qr.layers, qm)
    lamp = clipped_lam(res.lam, res.d_ml, rot.rclip, radius_mode, res.rho, spheres, res.ml_bits,
                       costs if extrinsic else None, prefer)
    out = []
    posterior = []
    for b in range(qr.layers * qm):
        sign = -1 if res.ml_bits[b] else 1
        if res.lam[b] == DMAX:
            posterior.append(None)
            value = sign * clip
        else:
            delta = lamp[b] - res.d_ml
            assert delta >= 0, "counter distance below the ML distance"
            posterior.append(sign * posterior_magnitude(delta, rot))
            value = posterior[-1]
            if extrinsic:
                value -= align_apriori(la_level[b], frac, frac_a)
            value = max(-clip, min(clip, value))
        out.append(value)
    return out, posterior


def soft_llrs(qr, rot, res, qm, clip, radius_mode, la, frac, frac_a, costs, prefer, extrinsic=True):
    # la in output order, costs and prefer by level; the LLRs leave in output order
    la_level = [read_apriori(v) for v in to_levels(qr, list(la), qm)]
    out, _ = soft_llr_levels(qr, rot, res, qm, clip, radius_mode, la_level, frac, frac_a, costs, prefer, extrinsic)
    return from_levels(qr, out, qm)


# WHOLE RE


@dataclass
class Config:
    layers: int = 4
    qm: int = 4
    order_mode: int = ORDER_NATURAL
    radius_mode: int = RADIUS_NONE
    frac: int = 0
    clip: int = LLR_MAX
    avg: int = None  # average budget of a budgeted RE, None without a tail
    soft: bool = False
    post: bool = False
    apr_frac: int = 0  # FA


@dataclass
class Detection:
    llr: list
    res: SearchResult
    qr: QrResult
    rot: RotResult
    hard: list = None  # ML bits in output order, the HARD field of the status beat
    posterior: list = None  # L_D of a soft RE in output order, None for a bit that was never reached
    first_path: list = None  # first descent of a soft RE, one symbol per level


_OPTIONAL = {"avg": None, "soft": False, "post": False, "apr_frac": 0}


def _cfg(cfg, name):
    # Only the fields that came with the tail and soft input may be left out
    if isinstance(cfg, dict):
        return cfg[name] if name in cfg or name not in _OPTIONAL else _OPTIONAL[name]
    return getattr(cfg, name) if hasattr(cfg, name) or name not in _OPTIONAL else _OPTIONAL[name]


def detect(H, y, nv, cfg, node_limit=None, qr=None, la=None):
    # la holds the a priori bytes of a soft RE in output order, all zeros with ZAPR, and is None for a hard RE
    layers = _cfg(cfg, "layers")
    qm = _cfg(cfg, "qm")
    radius_mode = _cfg(cfg, "radius_mode")
    clip = _cfg(cfg, "clip")
    frac = _cfg(cfg, "frac")
    avg = _cfg(cfg, "avg")
    if qr is None:
        qr = qr_group(H, layers, _cfg(cfg, "order_mode"))
    rot = rotate(qr, y, nv, qm, frac, clip)

    if not _cfg(cfg, "soft"):
        if la is not None:
            raise ValueError("a priori bytes for an RE without SOFT")
        res = search(qr, rot, qm, radius_mode, node_limit, avg)
        return Detection(llrs(qr, rot, res, qm, clip, radius_mode), res, qr, rot, output_bits(qr, res.ml_bits, qm))

    if la is None:
        raise ValueError("a soft RE needs its a priori bytes, all zeros with ZAPR")
    frac_a = _cfg(cfg, "apr_frac")
    extrinsic = not _cfg(cfg, "post")
    la_level, costs, prefer = apriori_inputs(qr, rot, la, qm, frac_a)
    path = first_descent(qr, rot, qm, la_level, frac_a, costs, prefer)
    res = search(qr, rot, qm, radius_mode, node_limit, avg, costs=costs, prefer=prefer, first_path=path,
                 extrinsic=extrinsic)
    out, posterior = soft_llr_levels(qr, rot, res, qm, clip, radius_mode, la_level, frac, frac_a, costs, prefer,
                                     extrinsic)
    return Detection(from_levels(qr, out, qm), res, qr, rot, output_bits(qr, res.ml_bits, qm),
                     from_levels(qr, posterior, qm), path)

# BUDGET POOL


TOPUP_MAX = 32
TOPUP_ASK = 8  # nodes left at which a context asks


def asks_topup(avg, cap, grant, nodes, layers, reach, ask=TOPUP_ASK):
    # reach: node count after the last whole turn before the finish-by time
    return layers >= 2 and avg <= grant < cap and grant - nodes <= ask and grant < reach


class Pool:
    def __init__(self, pool_max=1024, topup_max=TOPUP_MAX):
        self.pool_max = pool_max
        self.topup_max = topup_max
        self.P = pool_max
        self.B = 0
        self.held = {}  # grant held per context, top-ups included, for callers that name the context

    def dispatch(self, avg, cap, layers, trim=None, unlimited=False, context=None):
        if unlimited:
            return NODE_LIMIT
        assert layers <= avg <= cap <= 512
        grant = avg
        if trim is not None:
            grant = max(layers, min(grant, trim))
        if grant < avg:
            self.P = min(self.P + avg - grant, self.pool_max - self.B)
            self.check()
        if context is not None:
            self.held[context] = grant
        return grant

    def topup(self, cap, grant, room=None, context=None):
        # A named context that has completed is never served, and None says so
        if context is not None:
            if context not in self.held:
                return None
            grant = self.held[context]
        assert grant <= cap
        amount = min(self.topup_max, cap - grant, self.P)
        if room is not None:
            amount = max(0, min(amount, room))
        self.P -= amount
        self.B += amount
        self.check()
        if context is not None:
            self.held[context] = grant + amount
        return amount

    def complete(self, avg, grant, nodes, unlimited=False, context=None):
        if unlimited:
            return
        if context is not None:
            grant = self.held.pop(context)
        assert nodes <= grant
        self.B -= max(0, grant - avg)
        self.P = min(self.P + grant - nodes, self.pool_max - self.B)
        self.check()

    def cycle(self, completion=None, dispatch=None, request=None):
        # Argument tuples as for complete, dispatch and topup, applied in that order
        if completion is not None:
            self.complete(*completion)
        grant = None if dispatch is None else self.dispatch(*dispatch)
        amount = None if request is None else self.topup(*request)
        return grant, amount

    def check(self):
        assert self.P >= 0 and self.B >= 0 and self.P + self.B <= self.pool_max, (self.P, self.B)


# FLOATING-POINT MAX-LOG

_LATTICE_CACHE = {}


def _layer_points(qm, layers):
    # Lattice points of `layers` layers, label bits MSB first with layer 0 leading
    key = (qm, layers)
    if key not in _LATTICE_CACHE:
        npoints = 1 << (qm * layers)
        labels = np.arange(npoints)
        bits = ((labels[:, None] >> np.arange(qm * layers - 1, -1, -1)[None, :]) & 1).astype(np.int8)
        half = qm // 2
        table = np.array(AMP_TABLE[qm])
        weights = 1 << np.arange(half - 1, -1, -1)
        points = np.zeros((npoints, layers), dtype=complex)
        for layer in range(layers):
            lb = bits[:, layer * qm:(layer + 1) * qm]
            points[:, layer] = table[lb[:, 0::2] @ weights] + 1j * table[lb[:, 1::2] @ weights]
        _LATTICE_CACHE[key] = (points, bits)
    return _LATTICE_CACHE[key]


def _metrics(H, y, qm, layers):
    npoints = 1 << (qm * layers)
    if npoints > ML_POINTS_MAX:
        raise ValueError(f"exhaustive search of {layers} layers at Qm {qm} needs {npoints} points, "
                         f"more than {ML_POINTS_MAX}")
    h = np.array([[complex(*H[a][l]) for l in range(layers)] for a in range(NUM_ANT)])
    yv = np.array([complex(*y[a]) for a in range(NUM_ANT)])

    # Split the layers in two halves and add their received points by broadcasting
    lead = layers // 2
    if lead:
        lead_points, _ = _layer_points(qm, lead)
        lead_rx = lead_points @ h[:, :lead].T
    else:
        lead_rx = np.zeros((1, NUM_ANT), dtype=complex)
    tail_points, _ = _layer_points(qm, layers - lead)
    tail_rx = tail_points @ h[:, lead:].T
    residual = (yv[None, :] - lead_rx)[:, None, :] - tail_rx[None, :, :]
    metric = (residual.real ** 2 + residual.imag ** 2).sum(axis=2).reshape(-1)
    return metric


def _label_bits(index, nbits):
    return [(index >> (nbits - 1 - b)) & 1 for b in range(nbits)]


def _bit_minima(metric, nbits):
    # Label bit b sits at weight 2^(nbits-1-b), so one reshape splits the lattice by it
    out = np.empty((nbits, 2))
    for b in range(nbits):
        split = metric.reshape(1 << b, 2, -1).min(axis=2)
        out[b] = split.min(axis=0)
    return out


def maxlog_float(H, y, sigma2, qm, layers):
    minima = _bit_minima(_metrics(H, y, qm, layers) / sigma2, qm * layers)
    return minima[:, 1] - minima[:, 0]


def float_metric(H, y, qm, layers, bits):
    total = 0
    for a in range(NUM_ANT):
        acc = complex(*y[a])
        for layer in range(layers):
            t, u = amp_of_bits(qm, bits[layer * qm:(layer + 1) * qm])
            acc -= complex(*H[a][layer]) * complex(t, u)
        total += acc.real ** 2 + acc.imag ** 2
    return total


def ml_exhaustive(H, y, qm, layers):
    return _label_bits(int(np.argmin(_metrics(H, y, qm, layers))), qm * layers)
