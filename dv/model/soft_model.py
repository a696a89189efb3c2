import numpy as np

import hsd_model as m
from hsd_model import (BIT_POSITIONS, LA_MAX, NORM, _leaf_choice, _metrics, amplitudes, apriori_cost,  # noqa: F401
                       cost_tables, from_levels, preferred_bit, soft_llrs, to_levels)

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


def symbol_cost(sym, level, tables, qm):
    amps = amplitudes(qm)
    return tables[0][level][amps.index(sym[0])] + tables[1][level][amps.index(sym[1])]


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


def lookahead_path_gram(H, y, nv, qm, order, la_level, frac_a, tables):
    # The same estimator on the exact inputs of the look-ahead unit, Hn and y, in place of R and yh: per level
    # above the leaf the Schur complement of the levels below with their priors, without the level's own prior.
    # Returns the path by level with None at level 0.
    size = len(order)
    peak = max(abs(H[a][l][p]) for a in range(m.NUM_ANT) for l in range(size) for p in (0, 1))
    sh = 0
    if 0 < peak < (1 << 15):
        sh = 15 - peak.bit_length() + 1
    hn = np.array([[complex(*H[a][l]) for l in order] for a in range(m.NUM_ANT)]) * 2.0 ** sh
    yv = np.array([complex(*v) for v in y]) * 2.0 ** sh
    nv_m = max(1, nv & 0xFFF)
    sigma2 = nv_m * 2.0 ** ((nv >> 12) + 2 * sh)
    amps = np.array(amplitudes(qm), dtype=float)
    means = np.zeros(size, dtype=complex)
    weight = np.zeros(size)
    for k in range(size):
        means[k], variance = apriori_moments(la_level[k * qm:(k + 1) * qm], frac_a, qm)
        weight[k] = sigma2 / max(VARIANCE_FLOOR, variance)
    gram = hn.conj().T @ hn
    loaded = gram + np.diag(weight)
    rhs = hn.conj().T @ yv + weight * means

    syms = [None] * size
    for k in range(size - 1, 0, -1):
        below = list(range(k))
        gain = np.linalg.solve(loaded[np.ix_(below, below)], loaded[below, :])
        schur = gram[k, :] - loaded[k, below] @ gain
        beta = (rhs[k] - weight[k] * means[k]) - loaded[k, below] @ np.linalg.solve(loaded[np.ix_(below, below)],
                                                                                     rhs[below])
        beta -= sum(schur[j] * complex(*syms[j]) for j in range(k + 1, size))
        alpha = schur[k].real
        pick = []
        for part, cost in ((beta.real, tables[0][k]), (beta.imag, tables[1][k])):
            metric = alpha * amps * amps - 2 * part * amps + np.asarray(cost) * 65536.0
            pick.append(int(amps[int(np.argmin(metric))]))
        syms[k] = tuple(pick)
    return syms


def full_metric_path(qr, rot, qm, la_level, frac_a, costs, prefer):
    # First descent that chooses every level above the leaf on the full metric, then the soft leaf: per dimension
    # the amplitude of smallest r^2 t^2 - 2 r e t + 2^16 c(t), exact, ties to the earlier one in zigzag order.
    # The block built it in rotation and withdrew it (study note, Full-metric descent); it takes the arguments of
    # hsd_model.first_descent.
    del la_level, frac_a
    amps = amplitudes(qm)
    cost_i, cost_q = m.cost_tables(costs, prefer, qm, qr.layers)
    path = [None] * qr.layers
    for k in range(qr.layers - 1, 0, -1):
        e = m._center(qr, rot.yh, path, k)
        r = qr.R[k][k][0]
        path[k] = tuple(_full_metric_choice(x, r, amps, cost) for x, cost in ((e[0], cost_i[k]), (e[1], cost_q[k])))
    e = m._center(qr, rot.yh, path, 0)
    path[0] = _leaf_choice(e, qr.R[0][0][0], amps, cost_i[0], cost_q[0]).sym
    return path


def _full_metric_choice(x, r, amps, cost):
    full = [r * r * t * t - 2 * r * x * t + (cost[n] << 16) for n, t in enumerate(amps)]
    return amps[min(m._zigzag_positions(x, r, amps), key=full.__getitem__)]


def path_metric(qr, rot, syms, tables, qm):
    # Integer metric of a whole path: Euclidean distance plus the a priori cost of every level
    return m.path_metric(qr, rot, syms, tables[0], tables[1], amplitudes(qm))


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


def soft_search(qr, rot, qm, radius_mode, costs, prefer, node_limit=None, avg=None, **options):
    # The model's one search with a priori, in the argument order of the study
    return m.search(qr, rot, qm, radius_mode, node_limit, avg, costs=costs, prefer=prefer, **options)


# LOOK-AHEAD FIRST DESCENT


def detect_lookahead(H, y, nv, cfg, node_limit=None, qr=None, la=None):
    # hsd_model.detect with the look-ahead path as the first descent of a soft RE, as the look-ahead unit and
    # rotation form it; a hard RE and a soft RE at L = 1 are detected exactly as hsd_model.detect does
    import hsd_lookahead

    if not m._cfg(cfg, "soft") or m._cfg(cfg, "layers") == 1:
        return m.detect(H, y, nv, cfg, node_limit=node_limit, qr=qr, la=la)
    if la is None:
        raise ValueError("a soft RE needs its a priori bytes, all zeros with ZAPR")
    qm = m._cfg(cfg, "qm")
    frac = m._cfg(cfg, "frac")
    clip = m._cfg(cfg, "clip")
    radius_mode = m._cfg(cfg, "radius_mode")
    frac_a = m._cfg(cfg, "apr_frac")
    extrinsic = not m._cfg(cfg, "post")
    if qr is None:
        qr = m.qr_group(H, m._cfg(cfg, "layers"), m._cfg(cfg, "order_mode"))
    rot = m.rotate(qr, y, nv, qm, frac, clip)
    la_level, costs, prefer = m.apriori_inputs(qr, rot, la, qm, frac_a)
    path = hsd_lookahead.first_path(H, y, nv, qr, rot, qm, list(la), frac_a, costs, prefer)
    res = m.search(qr, rot, qm, radius_mode, node_limit, m._cfg(cfg, "avg"), costs=costs, prefer=prefer,
                   first_path=path, extrinsic=extrinsic)
    out, posterior = m.soft_llr_levels(qr, rot, res, qm, clip, radius_mode, la_level, frac, frac_a, costs, prefer,
                                       extrinsic)
    return m.Detection(m.from_levels(qr, out, qm), res, qr, rot, m.output_bits(qr, res.ml_bits, qm),
                       m.from_levels(qr, posterior, qm), path)
