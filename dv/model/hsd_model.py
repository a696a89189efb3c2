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
    count = 0
    for threshold in range(-(side - 2), side - 1, 2):
        if x > r * threshold:
            count += 1
        else:
            break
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


class _Level:
    # Columns are the in-phase amplitudes in zigzag order
    __slots__ = ("e", "r", "side", "zi", "zq", "az", "bz", "count", "started", "given")

    def __init__(self, e, r, side):
        self.e = e
        self.r = r
        self.side = side
        self.zi = zi = zigzag(e[0], r, side)
        self.zq = zq = zigzag(e[1], r, side)
        x = e[0]
        self.az = [min(DMAX, ((x - r * t) ** 2) >> 16) for t in zi]
        x = e[1]
        self.bz = [min(DMAX, ((x - r * u) ** 2) >> 16) for u in zq]
        self.count = [0] * side
        self.started = 0
        self.given = 0

    def first(self):
        self.count[0] = 1
        self.started = 1
        self.given = 1
        return (self.zi[0], self.zq[0]), min(DMAX, self.az[0] + self.bz[0])

    def next(self):
        side = self.side
        if self.given == side * side:
            return None, None
        count = self.count
        az = self.az
        bz = self.bz
        best = None
        best_col = -1

        # Started columns, then the first unstarted one; later ones cannot win a tie
        for i in range(self.started):
            c = count[i]
            if c < side:
                v = az[i] + bz[c]
                if v > DMAX:
                    v = DMAX
                if best is None or v < best:
                    best = v
                    best_col = i
        if self.started < side:
            v = min(DMAX, az[self.started] + bz[0])
            if best is None or v < best:
                best = v
                best_col = self.started
                self.started += 1

        row = count[best_col]
        count[best_col] = row + 1
        self.given += 1
        return (self.zi[best_col], self.zq[row]), best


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
    rclip = min(DMAX, (clip * nv_m * (1 << (nv_e + 2 * sh))) >> (16 + frac))
    return RotResult(yh, syms, centers, peds[:size], invn, lsh, rclip, nv_m, nv_e)


def point_distance(qr, rot, syms):
    total = 0
    for k in range(qr.layers - 1, -1, -1):
        e = _center(qr, rot.yh, syms, k)
        total = min(DMAX, total + increment(e, qr.R[k][k][0], *syms[k]))
    return total


# SEARCH


@dataclass
class SearchResult:
    nodes: int
    ending: str
    d_ml: int
    ml_bits: list
    lam: list
    trace: list
    grant: int = NODE_LIMIT


def search(qr, rot, qm, radius_mode, node_limit=None):
    if radius_mode not in (RADIUS_NONE, RADIUS_FIXED):
        raise ValueError(f"radius mode {radius_mode} is not built")
    size = qr.layers
    side = 1 << (qm // 2)
    nbits = size * qm
    grant = NODE_LIMIT if node_limit is None else node_limit
    if grant < size or grant > NODE_LIMIT:
        raise ValueError(f"grant {grant} outside {size}..{NODE_LIMIT}")
    bits_of = SYMBOL_BITS[qm]
    bit_sets = BIT_SETS[qm]
    diag = [qr.R[k][k][0] for k in range(size)]
    fixed = radius_mode == RADIUS_FIXED

    # Initial state from the first descent
    levels = [None] * size
    path = [None] * size
    path_bits = [None] * size
    peds = [0] * (size + 1)
    for k in range(size - 1, -1, -1):
        levels[k] = _Level(rot.e[k], diag[k], side)
        sym, _ = levels[k].first()
        assert sym == rot.babai[k]
        if k > 0:
            path[k] = sym
            path_bits[k] = bits_of[sym]
            peds[k] = rot.ped[k]
    level = 0
    pending = rot.babai[0]
    pending_ped = rot.ped[0]

    d_ml = DMAX
    ml = [0] * nbits
    lam = [DMAX] * nbits
    nodes = size - 1
    trace = []
    ending = None

    while True:
        nodes += 1
        first_turn = nodes == size

        # Radius over the relevant bits
        if first_turn:
            passes = True
        elif pending is None:
            passes = False
        else:
            rad = 0
            for b in range((level + 1) * qm):
                if lam[b] > rad:
                    rad = lam[b]
            for j in range(level + 1, size):
                pb = path_bits[j]
                base = j * qm
                for q in range(qm):
                    if pb[q] != ml[base + q] and lam[base + q] > rad:
                        rad = lam[base + q]
            if fixed:
                rad = min(rad, min(DMAX, d_ml + rot.rclip))
            passes = pending_ped < rad

        exhausted = False
        if not passes:
            trace.append((level, "fail", pending, pending_ped))
            if level == size - 1:
                exhausted = True
            else:
                level += 1
                pending, inc = levels[level].next()
                pending_ped = None if pending is None else min(DMAX, peds[level + 1] + inc)
                path[level] = None
        elif level > 0:
            trace.append((level, "descend", pending, pending_ped))
            path[level] = pending
            path_bits[level] = bits_of[pending]
            peds[level] = pending_ped
            e = _center(qr, rot.yh, path, level - 1)
            level -= 1
            levels[level] = _Level(e, diag[level], side)
            pending, inc = levels[level].first()
            pending_ped = min(DMAX, peds[level + 1] + inc)
        else:
            trace.append((0, "leaf", pending, pending_ped))
            d_ml = _leaf_update(levels[0], pending, pending_ped, peds[1] if size > 1 else 0, path_bits,
                                d_ml, ml, lam, qm, bits_of, bit_sets, first_turn)
            if size == 1:
                exhausted = True
            else:
                level = 1
                pending, inc = levels[1].next()
                pending_ped = None if pending is None else min(DMAX, peds[2] + inc)
                path[1] = None

        if exhausted:
            ending = "done"
            break
        if nodes == grant:
            ending = "nlim" if node_limit is None else "grant"
            break

    return SearchResult(nodes, ending, d_ml, ml, lam, trace, grant)


def _leaf_update(state, sym, d, parent_ped, path_bits, d_ml, ml, lam, qm, bits_of, bit_sets, first=False):
    size = len(path_bits)
    leaf_bits = list(bits_of[sym])
    for j in range(1, size):
        leaf_bits.extend(path_bits[j])

    # Counter-symbol distances of the leaf level
    e, r = state.e, state.r
    t, u = sym
    a_x = dist1(e[0], r, t)
    b_x = dist1(e[1], r, u)
    counter = []
    for q in range(qm):
        zero, one = bit_sets[q // 2]
        if q % 2 == 0:
            flipped = one if leaf_bits[q] == 0 else zero
            best = min(dist1(e[0], r, a) for a in flipped)
            counter.append(min(DMAX, parent_ped + best + b_x))
        else:
            flipped = one if leaf_bits[q] == 0 else zero
            best = min(dist1(e[1], r, a) for a in flipped)
            counter.append(min(DMAX, parent_ped + a_x + best))

    # The first leaf becomes the ML point even at d = DMAX, so the bits of a saturated RE are the Babai point
    if d < d_ml or first:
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


# LLRS


def llr_magnitude(lam_b, d_ml, rot, clip, radius_mode):
    if lam_b == DMAX:
        return clip
    if radius_mode == RADIUS_FIXED:
        lam_b = min(lam_b, min(DMAX, d_ml + rot.rclip))
    delta = lam_b - d_ml
    assert delta >= 0, "counter distance below the ML distance"
    if delta == 0:
        return 0
    if rot.lsh < 1:
        return clip
    mag = min(clip, (delta * rot.invn + (1 << (rot.lsh - 1))) >> rot.lsh)
    return max(1, mag)


def llrs(qr, rot, res, qm, clip, radius_mode):
    level_of = {layer: k for k, layer in enumerate(qr.order)}
    out = []
    for layer in range(qr.layers):
        k = level_of[layer]
        for q in range(qm):
            b = k * qm + q
            mag = llr_magnitude(res.lam[b], res.d_ml, rot, clip, radius_mode)
            out.append(-mag if res.ml_bits[b] else mag)
    return out


def output_bits(qr, bits, qm):
    level_of = {layer: k for k, layer in enumerate(qr.order)}
    return [bits[level_of[layer] * qm + q] for layer in range(qr.layers) for q in range(qm)]


# WHOLE RE


@dataclass
class Config:
    layers: int = 4
    qm: int = 4
    order_mode: int = ORDER_NATURAL
    radius_mode: int = RADIUS_NONE
    frac: int = 0
    clip: int = LLR_MAX


@dataclass
class Detection:
    llr: list
    res: SearchResult
    qr: QrResult
    rot: RotResult


def _cfg(cfg, name):
    return cfg[name] if isinstance(cfg, dict) else getattr(cfg, name)


def detect(H, y, nv, cfg, node_limit=None, qr=None):
    layers = _cfg(cfg, "layers")
    qm = _cfg(cfg, "qm")
    radius_mode = _cfg(cfg, "radius_mode")
    clip = _cfg(cfg, "clip")
    if qr is None:
        qr = qr_group(H, layers, _cfg(cfg, "order_mode"))
    rot = rotate(qr, y, nv, qm, _cfg(cfg, "frac"), clip)
    res = search(qr, rot, qm, radius_mode, node_limit)
    return Detection(llrs(qr, rot, res, qm, clip, radius_mode), res, qr, rot)


# BUDGET POOL


TOPUP_MAX = 32
TOPUP_ASK = 8  # nodes left at which a context asks


def asks_topup(avg, cap, grant, nodes):
    return avg <= grant < cap and grant - nodes <= TOPUP_ASK


class Pool:
    def __init__(self, pool_max=1024):
        self.pool_max = pool_max
        self.P = pool_max
        self.B = 0

    def dispatch(self, avg, cap, layers, trim=None, unlimited=False):
        if unlimited:
            return NODE_LIMIT
        assert layers <= avg <= cap <= 512
        grant = avg
        if trim is not None:
            grant = max(layers, min(grant, trim))
        if grant < avg:
            self.P = min(self.P + avg - grant, self.pool_max - self.B)
            self.check()
        return grant

    def topup(self, cap, grant):
        assert grant <= cap
        amount = min(TOPUP_MAX, cap - grant, self.P)
        self.P -= amount
        self.B += amount
        self.check()
        return amount

    def complete(self, avg, grant, nodes, unlimited=False):
        if unlimited:
            return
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
