import numpy as np

from hsd_model import (AMP_INDEX, BIT_POSITIONS, DMAX, NODE_LIMIT, NORM, RADIUS_NONE, SPHERES_MAX, SYMBOL_BITS,
                       SearchResult, Turn, _center, _metrics, _radius_update, _threshold_table, amplitudes, increment,
                       point_distance, radius_scheme, sphere_of_bits)

LA_MAX = 127  # a priori LLRs are 8-bit two's complement, saturated symmetrically

# MUTUAL INFORMATION

_HERMITE = np.polynomial.hermite_e.hermegauss(96)


def _log2_one_plus_exp(x):
    return np.logaddexp(0.0, x) / np.log(2.0)


def j_function(sigma):
    # Mutual information of a consistent Gaussian LLR, L ~ N(sigma^2 / 2, sigma^2) given bit 0
    if sigma <= 0:
        return 0.0
    nodes, weights = _HERMITE
    llr = sigma * sigma / 2 + sigma * nodes
    return float(1.0 - (weights * _log2_one_plus_exp(-llr)).sum() / np.sqrt(2 * np.pi))


def j_inverse(mi):
    if not 0 <= mi < 1:
        raise ValueError(f"mutual information {mi} outside [0, 1)")
    low, high = 0.0, 1.0
    while j_function(high) < mi:
        high *= 2
    for _ in range(80):
        mid = (low + high) / 2
        if j_function(mid) < mi:
            low = mid
        else:
            high = mid
    return (low + high) / 2


def mutual_information(llr, bits):
    # Time-average estimate, exact for consistent LLRs; llr in natural units, bit 0 positive
    sign = 1 - 2 * np.asarray(bits, dtype=float)
    return float(1.0 - _log2_one_plus_exp(-sign * np.asarray(llr, dtype=float)).mean())


def mutual_information_histogram(llr, bits, bins=100):
    # Estimate from the joint histogram of bit and LLR, which needs no consistency
    llr = np.asarray(llr, dtype=float)
    bits = np.asarray(bits)
    edges = np.histogram_bin_edges(llr, bins=bins)
    joint = np.array([np.histogram(llr[bits == value], bins=edges)[0] for value in (0, 1)], dtype=float)
    joint /= joint.sum()
    prior = joint.sum(axis=1, keepdims=True)
    marginal = joint.sum(axis=0, keepdims=True)
    mask = joint > 0
    return float((joint[mask] * np.log2(joint[mask] / (prior @ marginal)[mask])).sum())


def apriori_llrs(rng, bits, mi, frac):
    # Consistent Gaussian LLRs with the sign of the sent bit, quantized with frac fraction bits
    sigma = j_inverse(mi) if mi > 0 else 0.0
    sign = 1 - 2 * np.asarray(bits)
    llr = sign * (sigma * sigma / 2 + sigma * rng.standard_normal(sign.shape))
    return np.clip(np.rint(llr * (1 << frac)), -LA_MAX, LA_MAX).astype(int)


# A PRIORI COSTS


def to_levels(qr, values, qm):
    # Output order (layers in original order) to bits indexed by level
    return [values[qr.order[k] * qm + q] for k in range(qr.layers) for q in range(qm)]


def from_levels(qr, values, qm):
    level_of = {layer: k for k, layer in enumerate(qr.order)}
    return [values[level_of[layer] * qm + q] for layer in range(qr.layers) for q in range(qm)]


def apriori_cost(la, qr, rot, frac_a):
    # |L_A| in metric units, rounded, with the noise variance and group exponent of the RE
    scale = rot.nv_m << (rot.nv_e + 2 * qr.sh)
    shift = 16 + frac_a
    return min(DMAX, (abs(int(la)) * scale + (1 << (shift - 1))) >> shift)


def preferred_bit(la):
    return 1 if la < 0 else 0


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


def symbol_cost(sym, level, tables, qm):
    amps = amplitudes(qm)
    return tables[0][level][amps.index(sym[0])] + tables[1][level][amps.index(sym[1])]


def soft_clipped_lam(lam, d_ml, ml, rclip, radius_mode, rho, spheres, costs, prefer):
    # The clip acts on the extrinsic LLR, so a bound moves up by a_b where the ML bit agrees with L_A and down
    # where it does not
    if radius_mode == RADIUS_NONE:
        return list(lam)
    out = []
    for b, value in enumerate(lam):
        a = costs[b]
        agree = ml[b] == prefer[b]
        bound = d_ml + rclip + a if agree else d_ml + max(0, rclip - a)
        if spheres is not None:
            radius = rho[spheres[b]]
            sphere = d_ml + radius + a if agree else d_ml + max(0, radius - a)
            bound = min(bound, sphere)
        bound = min(DMAX, bound)
        out.append(value if value < bound else bound)
    return out


# LOOK-AHEAD DESCENT


def apriori_moments(la, frac_a, qm):
    # Mean and variance of one symbol on the odd lattice from its bits' a priori LLRs
    amps = np.array(amplitudes(qm), dtype=float)
    p_one = 1.0 / (1.0 + np.exp(np.asarray(la, dtype=float) / (1 << frac_a)))
    moments = []
    for dim in (0, 1):
        prob = np.ones(len(amps))
        for q in range(dim, qm, 2):
            zero, one = BIT_POSITIONS[qm][q]
            prob[zero] *= 1 - p_one[q]
            prob[one] *= p_one[q]
        mean = float((prob * amps).sum())
        moments.append((mean, float((prob * amps * amps).sum()) - mean * mean))
    return complex(moments[0][0], moments[1][0]), moments[0][1] + moments[1][1]


VARIANCE_FLOOR = 1e-3  # lattice units, keeps the prior rows finite for a near-certain symbol


def lookahead_path(qr, rot, qm, la_level, frac_a, tables, estimator="variance"):
    # Greedy descent on the metric plus the residual of the linear MMSE estimate of the undecided levels,
    # taken as one triangular system: R with a prior row per level, reduced by QR. The estimator uses the
    # a priori variances ("variance"), the symbol energy in their place ("mean"), or is left out ("greedy").
    size = qr.layers
    amps = np.array(amplitudes(qm), dtype=float)
    sigma2 = float(rot.nv_m << rot.nv_e) * float(1 << (2 * qr.sh))
    R = np.array([[complex(*qr.R[k][j]) for j in range(size)] for k in range(size)])
    yh = np.array([complex(*v) for v in rot.yh])
    means = np.zeros(size, dtype=complex)
    variances = np.full(size, float(NORM[qm]))
    for k in range(size):
        mean, variance = apriori_moments(la_level[k * qm:(k + 1) * qm], frac_a, qm)
        means[k] = mean
        if estimator == "variance":
            variances[k] = max(VARIANCE_FLOOR, variance)
    if estimator == "greedy":
        weight = np.zeros(size)
        r_mat, yt = R, yh
    else:
        weight = sigma2 / variances
        stacked = np.vstack([R, np.diag(np.sqrt(weight))])
        target = np.concatenate([yh, np.sqrt(weight) * means])
        q_mat, r_mat = np.linalg.qr(stacked)
        phase = np.diag(r_mat) / np.abs(np.diag(r_mat))
        r_mat = np.conj(phase)[:, None] * r_mat
        yt = np.conj(phase) * (q_mat.conj().T @ target)

    # Per dimension the prior row of the decided level is taken out and its exact cost put in
    syms = [None] * size
    for k in range(size - 1, -1, -1):
        e = yt[k] - sum(r_mat[k, j] * complex(*syms[j]) for j in range(k + 1, size))
        r = r_mat[k, k].real
        pick = []
        for part, mean, cost in ((e.real, means[k].real, tables[0][k]), (e.imag, means[k].imag, tables[1][k])):
            metric = (part - r * amps) ** 2 - weight[k] * (amps - mean) ** 2 + np.asarray(cost) * 65536.0
            pick.append(int(amps[int(np.argmin(metric))]))
        syms[k] = tuple(pick)
    return syms


def path_metric(qr, rot, syms, tables, qm):
    # Integer metric of a whole path: Euclidean distance plus the a priori cost of every level
    total = point_distance(qr, rot, syms)
    for k, sym in enumerate(syms):
        total += symbol_cost(sym, k, tables, qm)
    return min(DMAX, total)


# SOFT SEARCH


def _zigzag_order(x, r, amps):
    # Positions in amplitudes() by distance from the center, ties to the lower amplitude
    side = len(amps)
    if r == 0:
        return list(range(side - 1, -1, -1)) if x > 0 else list(range(side))
    dist = [abs(x - r * t) for t in amps]
    return sorted(range(side), key=dist.__getitem__)


class _SoftLevel:
    # As the hard level, with the a priori cost of each column and row beside its Euclidean increment
    __slots__ = ("above", "zi", "zq", "az", "bz", "ca", "cb", "cb_suffix", "col_pattern", "row_pattern", "count",
                 "cols", "rows", "ready", "version", "base", "excluded", "tight")

    def __init__(self, e, r, amps, patterns, above, cost_i, cost_q, tight=True, excluded=None):
        self.above = above
        self.tight = tight
        side = len(amps)
        x, y = e

        col_order = _zigzag_order(x, r, amps)
        row_order = _zigzag_order(y, r, amps)
        self.zi = [amps[n] for n in col_order]
        self.zq = [amps[n] for n in row_order]
        self.az = [((x - r * t) ** 2) >> 16 for t in self.zi]
        self.bz = [((y - r * u) ** 2) >> 16 for u in self.zq]
        self.ca = [cost_i[n] for n in col_order]
        self.cb = [cost_q[n] for n in row_order]
        self.col_pattern = [patterns[n] for n in col_order]
        self.row_pattern = [patterns[n] for n in row_order]

        # Smallest quadrature cost from each row on, for the bound of a column
        suffix = [DMAX] * (side + 1)
        for j in range(side - 1, -1, -1):
            suffix[j] = min(suffix[j + 1], self.cb[j])
        self.cb_suffix = suffix

        # The symbol of the first descent is out as soon as the level starts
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

    def select(self, col_table, row_table):
        # A column or row is cleared on a lower bound of every symbol it still holds, never on its minimum alone
        count = self.count
        az, bz, ca, cb = self.az, self.bz, self.ca, self.cb
        above = self.above
        low = self.base - above
        side = len(count)
        tight = self.tight
        ex_i, ex_j = self.excluded
        best = best_i = best_j = -1

        # Column minima
        col_pattern = self.col_pattern
        kept = []
        for i in self.cols:
            j = count[i]
            if i == ex_i and j == ex_j:
                j += 1
            if j < side:
                v = az[i] + bz[j]
                bound = v + ca[i] + self.cb_suffix[j] if tight else v
                if bound < low or bound + above < col_table[col_pattern[i]]:
                    kept.append(i)
                    if best_i < 0 or v < best:
                        best, best_i, best_j = v, i, j
        cleared_cols = len(self.cols) - len(kept)
        self.cols = kept

        # Row minima, each in the first column that has not passed the row
        row_pattern = self.row_pattern
        kept = []
        for j in self.rows:
            first = -1
            lowest = DMAX
            for i in range(side):
                if count[i] <= j and not (i == ex_i and j == ex_j):
                    if first < 0:
                        first = i
                        if not tight:
                            break
                    if ca[i] < lowest:
                        lowest = ca[i]
            if first < 0:
                continue
            v = az[first] + bz[j]
            bound = v + cb[j] + lowest if tight else v
            if bound < low or bound + above < row_table[row_pattern[j]]:
                kept.append(j)
                if best_i < 0 or v < best or (v == best and first < best_i):
                    best, best_i, best_j = v, first, j
        cleared_rows = len(self.rows) - len(kept)
        self.rows = kept

        if best_i < 0:
            self.ready = None
            return cleared_cols, cleared_rows, 0

        skipped = best_j - count[best_i] - (best_i == ex_i and count[best_i] <= ex_j < best_j)
        count[best_i] = best_j + 1
        self.ready = (best_i, best_j, self.full(best_i, best_j))
        return cleared_cols, cleared_rows, skipped


def _leaf_choice(e, r, amps, cost_i, cost_q):
    # Per dimension the amplitude of smallest full cost, ties to the earlier one in zigzag order, so that with
    # zero costs the leaf is the slice
    x, y = e
    a_all = [((x - r * a) ** 2) >> 16 for a in amps]
    b_all = [((y - r * a) ** 2) >> 16 for a in amps]
    full_a = [a_all[n] + cost_i[n] for n in range(len(amps))]
    full_b = [b_all[n] + cost_q[n] for n in range(len(amps))]
    n_t = min(_zigzag_order(x, r, amps), key=full_a.__getitem__)
    n_u = min(_zigzag_order(y, r, amps), key=full_b.__getitem__)
    return (amps[n_t], amps[n_u]), full_a, full_b, n_t, n_u


def _soft_leaf_update(leaf, sym, d, parent_ped, path_bits, d_ml, ml, lam, qm, bits_of, new_point):
    full_a, full_b, n_t, n_u = leaf
    size = len(path_bits)
    leaf_bits = list(bits_of[sym])
    for j in range(1, size):
        leaf_bits.extend(path_bits[j])

    # Counter-symbols of the leaf level from the full costs of every amplitude
    counter = []
    for q, (zero, one) in enumerate(BIT_POSITIONS[qm]):
        flipped = one if leaf_bits[q] == 0 else zero
        if q % 2 == 0:
            counter.append(min(DMAX, parent_ped + min(map(full_a.__getitem__, flipped)) + full_b[n_u]))
        else:
            counter.append(min(DMAX, parent_ped + full_a[n_t] + min(map(full_b.__getitem__, flipped))))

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


def soft_search(qr, rot, qm, radius_mode, costs, prefer, node_limit=None, avg=None, tight=True, seed=None,
                first_path=None, extrinsic=True):
    # costs and prefer are per bit by level. seed is a path by level whose point starts as the ML point with
    # every counter distance unreached. first_path replaces the first descent, and its symbol of each level
    # is left out of that level's enumeration. Without extrinsic the radius clips the a posteriori LLRs.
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
    tables = cost_tables(costs, prefer, qm, size)
    cost_i, cost_q = tables
    shifts = costs if extrinsic else [0] * nbits

    # Search state
    d_ml = DMAX
    ml = [0] * nbits
    lam = [DMAX] * nbits
    rho = [DMAX] * SPHERES_MAX
    armed = [False] * SPHERES_MAX
    seeded = seed is not None
    if seeded:
        d_ml = path_metric(qr, rot, seed, tables, qm)
        ml = [bit for sym in seed for bit in bits_of[tuple(sym)]]
    version = 0
    lamp = [DMAX] * nbits
    usual = [DMAX] * nbits
    below = [0] + [DMAX] * size

    path = [None] * size
    path_bits = [None] * size
    path_pattern = [None] * size
    peds = [0] * (size + 1)
    levels = [None] * size

    level_version = [0] * size
    table_version = [-1] * size
    col_tables = [None] * size
    row_tables = [None] * size

    def tables_of(k):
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
        base = below[k]
        for j in range(k + 1, size):
            col_table, row_table = tables_of(j)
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
        usual = soft_clipped_lam(lam, d_ml, ml, rclip, radius_mode, rho, spheres, shifts, prefer)
        lamp = [v if v < d_ml else d_ml for v in usual] if tail else usual
        for k in range(size):
            part = lamp[k * qm:(k + 1) * qm]
            if part != lamp_old[k * qm:(k + 1) * qm] or ml[k * qm:(k + 1) * qm] != m_old[k * qm:(k + 1) * qm]:
                level_version[k] += 1
            top = max(part)
            below[k + 1] = top if top > below[k] else below[k]
        return lamp, usual

    def leaf_passes(ped):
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

    # Initial state from the first descent, or from the given path
    for k in range(size - 1, 0, -1):
        e = _center(qr, rot.yh, path, k)
        excluded = None if first_path is None else tuple(first_path[k])
        level = _SoftLevel(e, diag[k], amps, patterns, peds[k + 1], cost_i[k], cost_q[k], tight, excluded)
        if first_path is None:
            sym = (level.zi[0], level.zq[0])
            ped = level.full(0, 0)
        else:
            sym = tuple(first_path[k])
            ped = min(DMAX, peds[k + 1] + increment(e, diag[k], *sym) + cost_i[k][amps.index(sym[0])]
                      + cost_q[k][amps.index(sym[1])])
        levels[k] = level
        enter(k, sym, ped)
    for k in range(size - 1, 0, -1):
        levels[k].base = base_of(k)
        levels[k].version = version
        levels[k].select(*tables_of(k))
    level = 0
    leaf_center = _center(qr, rot.yh, path, 0)
    leaf = _leaf_choice(leaf_center, diag[0], amps, cost_i[0], cost_q[0])
    pending = leaf[0]
    pending_index = None
    pending_ped = min(DMAX, peds[1] + leaf[1][leaf[3]] + leaf[2][leaf[4]])

    nodes = size - 1
    trace = []
    append = trace.append
    ending = None

    tail = False
    while True:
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
            first = nodes == size
            if tail:
                passes = first or leaf_passes(pending_ped)
            else:
                passes = first or pending_ped < below[1] or pending_ped < base_of(0)
            if passes:
                rule = "leaf"
                d_old = d_ml
                m_old = list(ml)
                lam_old = list(lam)
                d_ml = _soft_leaf_update(leaf[1:], pending, pending_ped, peds[1] if size > 1 else 0, path_bits,
                                         d_ml, ml, lam, qm, bits_of, first and not seeded)
                if spheres is not None:
                    _radius_update(spheres, used, scheme, rho, armed, first, d_old, m_old, lam_old, d_ml, ml, lam)
                version += 1
                lamp, usual = refresh(lamp, m_old, d_ml, tail)
            else:
                rule = "up"
        else:
            current = levels[level]
            if current.version != version:
                current.base = base_of(level)
                current.version = version
            col_table, row_table = tables_of(level)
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
                    leaf_center = e
                    leaf = _leaf_choice(e, diag[0], amps, cost_i[0], cost_q[0])
                    pending = leaf[0]
                    pending_ped = min(DMAX, pending_ped + leaf[1][leaf[3]] + leaf[2][leaf[4]])
                else:
                    child = _SoftLevel(e, diag[level], amps, patterns, pending_ped, cost_i[level], cost_q[level],
                                       tight)
                    levels[level] = child
                    pending = (child.zi[0], child.zq[0])
                    pending_ped = child.full(0, 0)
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


# LLRS


def soft_llrs(qr, rot, res, qm, clip, radius_mode, la, frac, frac_a, costs, prefer, extrinsic=True):
    # la in output order. L_D is formed unclipped, and in extrinsic mode L_E = L_D - L_A takes the clip.
    spheres = sphere_of_bits(radius_mode, qr.layers, qm)
    shifts = costs if extrinsic else [0] * len(costs)
    lamp = soft_clipped_lam(res.lam, res.d_ml, res.ml_bits, rot.rclip, radius_mode, res.rho, spheres, shifts,
                            prefer)
    la_level = to_levels(qr, list(la), qm)
    out = []
    for b in range(qr.layers * qm):
        sign = -1 if res.ml_bits[b] else 1
        if res.lam[b] == DMAX:
            out.append(sign * clip)
            continue
        delta = lamp[b] - res.d_ml
        assert delta >= 0, "counter distance below the ML distance"
        if delta == 0:
            mag = 0
        elif rot.lsh >= 1:
            mag = max(1, (delta * rot.invn + (1 << (rot.lsh - 1))) >> rot.lsh)
        else:
            mag = (delta * rot.invn) << -rot.lsh
        posterior = sign * mag
        if extrinsic:
            prior = la_level[b] << (frac - frac_a) if frac >= frac_a else la_level[b] >> (frac_a - frac)
            out.append(max(-clip, min(clip, posterior - prior)))
        else:
            out.append(max(-clip, min(clip, posterior)))
    return from_levels(qr, out, qm)


# FLOATING-POINT MAX-LOG WITH A PRIORI


def maxlog_apriori_float(H, y, sigma2, qm, layers, la_nat):
    # la_nat in natural units and output order; returns the a posteriori LLRs
    metric = _metrics(H, y, qm, layers) / sigma2
    nbits = qm * layers
    labels = np.arange(len(metric))
    bits = (labels[:, None] >> np.arange(nbits - 1, -1, -1)[None, :]) & 1
    la_nat = np.asarray(la_nat, dtype=float)
    prefer = (la_nat < 0).astype(int)
    metric = metric + (bits != prefer[None, :]) @ np.abs(la_nat)
    out = np.empty(nbits)
    for b in range(nbits):
        split = metric.reshape(1 << b, 2, -1).min(axis=2).min(axis=0)
        out[b] = split[1] - split[0]
    return out
