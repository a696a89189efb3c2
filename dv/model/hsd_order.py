from itertools import permutations

from hsd_model import (AMP_TABLE, DMAX, NUM_ANT, ORDER_NATURAL, cmul, cmul_conj, increment, qr_group, sat,
                       slice_amp)

U_W = 26
SCORE_W = 37


def pilot_vector(pilot):
    if pilot is None:
        return [(0, 0)] * NUM_ANT
    if len(pilot) != NUM_ANT:
        raise ValueError(f"pilot needs {NUM_ANT} antennas, got {len(pilot)}")
    return [(0, 0) if value is None else (int(value[0]), int(value[1])) for value in pilot]


def pilot_products(H, layers, sh, pilot):
    yp = pilot_vector(pilot)
    products = []
    for layer in range(layers):
        re = im = 0
        for a in range(NUM_ANT):
            p = cmul_conj((H[a][layer][0] << sh, H[a][layer][1] << sh), yp[a])
            re += p[0]
            im += p[1]
        products.append((re, im))
    return products


def _residual(value):
    return min(DMAX, value[0] * value[0] >> 16) + min(DMAX, value[1] * value[1] >> 16)


def pilot_residuals(qr, products, qm):
    """Forward substitution and partial Babai residuals of one order: (u, t, Q, rho) by level."""
    size = qr.layers
    side = 1 << (qm // 2)

    # Forward substitution
    u = []
    for k in range(size):
        if qr.zdiag[k]:
            u.append((0, 0))
            continue
        v_re = products[qr.order[k]][0] << qr.sh
        v_im = products[qr.order[k]][1] << qr.sh
        for i in range(k):
            p = cmul_conj(qr.R[i][k], u[i])
            v_re -= p[0]
            v_im -= p[1]
        bits = qr.R[k][k][0].bit_length()
        mult = qr.diag_recip[k]
        u.append((sat((v_re * mult + (1 << (bits + 16))) >> (bits + 17), U_W),
                  sat((v_im * mult + (1 << (bits + 16))) >> (bits + 17), U_W)))

    # Babai residuals, one column at a time from the root
    g = list(u)
    t = [None] * size
    q = [0] * (size + 1)
    rho = [0] * size
    for k in range(size - 1, -1, -1):
        r = qr.R[k][k][0]
        t[k] = (slice_amp(g[k][0], r, side), slice_amp(g[k][1], r, side))
        q[k] = min(DMAX, q[k + 1] + increment(g[k], r, *t[k]))
        for m in range(k):
            p = cmul(qr.R[m][k], t[k])
            g[m] = (g[m][0] - p[0], g[m][1] - p[1])
        rho[k] = q[k] + sum(_residual(g[m]) for m in range(k))
    return u, t, q[:size], rho


def order_scores(H, layers, qm, pilot):
    """Every order of the group with its score, by order index."""
    if qm not in AMP_TABLE:
        raise ValueError(f"QAM order {qm} is not defined")
    if not 1 <= layers <= NUM_ANT:
        raise ValueError(f"{layers} layers")
    scores = []
    products = None
    for order in permutations(range(layers)):
        qr = qr_group(H, layers, ORDER_NATURAL, fixed_order=list(order))
        if products is None:
            products = pilot_products(H, layers, qr.sh, pilot)
        _, _, _, rho = pilot_residuals(qr, products, qm)
        score = sum(rho)
        assert 0 <= score < (1 << SCORE_W)
        scores.append((order, score))
    return scores


def min_residual_order(H, layers, qm, pilot):
    scores = order_scores(H, layers, qm, pilot)
    best = min(range(len(scores)), key=lambda index: (scores[index][1], index))
    return list(scores[best][0])
