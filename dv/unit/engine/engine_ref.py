"""A second search, written from the detection algorithm note alone, to cross-check the model."""

from collections import namedtuple

import hsd_model as hm

DMAX = hm.DMAX

Turn = namedtuple("Turn", "level rule sym ped cleared_cols cleared_rows skipped")


class Result:
    def __init__(self, **values):
        self.__dict__.update(values)


def add(*values):
    return min(DMAX, sum(values))


def spheres_of(radius_mode, layers, qm):
    # Sphere index of every level-indexed bit, and the schedule
    if radius_mode < 2:
        return None, 0
    bits = range(layers * qm)
    if radius_mode in (2, 3):
        index = [0 for b in bits]
    elif radius_mode in (4, 5):
        index = [b // qm for b in bits]
    else:
        index = [2 * (b // qm) + (b % qm) % 2 for b in bits]
    return index, 1 if radius_mode % 2 == 0 else 2


class Level:
    def __init__(self, e, r, qm):
        side = 1 << (qm // 2)
        self.side = side
        self.e = e
        self.r = r
        self.zi = hm.zigzag(e[0], r, side)
        self.zq = hm.zigzag(e[1], r, side)
        self.az = [hm.dist1(e[0], r, t) for t in self.zi]
        self.bz = [hm.dist1(e[1], r, u) for u in self.zq]
        self.count = [0] * side
        self.col_valid = [True] * side
        self.row_valid = [True] * side
        # In-phase bits of each column and quadrature bits of each row
        self.col_bits = [hm.symbol_bits(qm, t, self.zq[0])[0::2] for t in self.zi]
        self.row_bits = [hm.symbol_bits(qm, self.zi[0], u)[1::2] for u in self.zq]

    def increment(self, i, j):
        return add(self.az[i], self.bz[j])

    def symbol(self, i, j):
        return (self.zi[i], self.zq[j])

    def take(self, i, j):
        self.count[i] = j + 1

    def row_head(self, j):
        for i in range(self.side):
            if self.count[i] <= j:
                return i
        return None

    def select(self, ped_above, base, col_thr, row_thr):
        side = self.side
        cleared_cols = cleared_rows = 0
        col_keep = []
        for i in range(side):
            keep = False
            if self.col_valid[i] and self.count[i] < side:
                p = add(ped_above, self.increment(i, self.count[i]))
                keep = p < base or p < col_thr[i]
            col_keep.append(keep)
        row_keep = []
        for j in range(side):
            keep = False
            if self.row_valid[j]:
                i = self.row_head(j)
                if i is not None:
                    p = add(ped_above, self.increment(i, j))
                    keep = p < base or p < row_thr[j]
            row_keep.append(keep)
        for i in range(side):
            if self.col_valid[i] and not col_keep[i]:
                self.col_valid[i] = False
                cleared_cols += 1
        for j in range(side):
            if self.row_valid[j] and not row_keep[j]:
                self.row_valid[j] = False
                cleared_rows += 1

        best = None
        for i in range(side):
            if self.col_valid[i]:
                key = (self.increment(i, self.count[i]), i, self.count[i])
                best = key if best is None or key < best else best
        for j in range(side):
            if self.row_valid[j]:
                i = self.row_head(j)
                key = (self.increment(i, j), i, j)
                best = key if best is None or key < best else best
        if best is None:
            return None, cleared_cols, cleared_rows, 0

        # Symbols passed over in the chosen column
        _, i, j = best
        skipped = j - self.count[i]
        self.take(i, j)
        return (i, j), cleared_cols, cleared_rows, skipped


def search(qr, rot, qm, radius_mode, node_limit=None):
    size = qr.layers
    nbits = size * qm
    grant = hm.NODE_LIMIT if node_limit is None else node_limit
    diag = [qr.R[k][k][0] for k in range(size)]
    bits_of = hm.SYMBOL_BITS[qm]
    sphere, scheme = spheres_of(radius_mode, size, qm)
    nspheres = 0 if sphere is None else max(sphere) + 1
    rho = [DMAX] * nspheres
    armed = [False] * nspheres

    def center(path, k):
        e_re, e_im = rot.yh[k]
        for j in range(k + 1, size):
            p = hm.cmul(qr.R[k][j], path[j])
            e_re -= p[0]
            e_im -= p[1]
        return e_re, e_im

    # Initial state from the first descent
    levels = [None] * size
    path = [None] * size
    peds = [0] * (size + 1)
    cand = [None] * size  # N_k as (column, row)
    for k in range(size - 1, -1, -1):
        levels[k] = Level(rot.e[k], diag[k], qm)
        levels[k].take(0, 0)
        assert levels[k].symbol(0, 0) == tuple(rot.babai[k])
        if k > 0:
            path[k] = tuple(rot.babai[k])
            peds[k] = rot.ped[k]
            full = [DMAX] * levels[k].side
            cand[k] = levels[k].select(peds[k + 1], DMAX, full, full)[0]
    level = 0
    pending = (0, 0)
    pending_ped = rot.ped[0]

    d_ml = DMAX
    ml = [0] * nbits
    lam = [DMAX] * nbits
    nodes = size - 1
    trace = []

    def clipped():
        out = list(lam)
        if radius_mode >= 1:
            limit = add(d_ml, rot.rclip)
            out = [min(value, limit) for value in out]
        if sphere is not None:
            out = [min(value, add(d_ml, rho[sphere[b]])) for b, value in enumerate(out)]
        return out

    def thresholds(k, lamp):
        base = 0
        for b in range(k * qm):
            base = max(base, lamp[b])
        for j in range(k + 1, size):
            pb = bits_of[path[j]]
            for q in range(qm):
                if pb[q] != ml[j * qm + q]:
                    base = max(base, lamp[j * qm + q])
        state = levels[k]
        col_thr = []
        for i in range(state.side):
            thr = 0
            for d, bit in enumerate(state.col_bits[i]):
                b = k * qm + 2 * d
                if bit != ml[b]:
                    thr = max(thr, lamp[b])
            col_thr.append(thr)
        row_thr = []
        for j in range(state.side):
            thr = 0
            for d, bit in enumerate(state.row_bits[j]):
                b = k * qm + 2 * d + 1
                if bit != ml[b]:
                    thr = max(thr, lamp[b])
            row_thr.append(thr)
        return base, col_thr, row_thr

    def candidate_ped(k):
        if cand[k] is None:
            return None, None
        return cand[k], add(peds[k + 1], levels[k].increment(*cand[k]))

    ending = None
    while True:
        nodes += 1
        first = nodes == size
        lamp = clipped()
        cleared = (0, 0, 0)
        sym = None if pending is None else levels[level].symbol(*pending)
        entry_level, entry_ped = level, pending_ped
        exhausted = False
        move_up = False

        if pending is None:
            rule = "up"
            move_up = True
        else:
            if level > 0:
                base, col_thr, row_thr = thresholds(level, lamp)
                chosen, *cleared = levels[level].select(peds[level + 1], base, col_thr, row_thr)
                cand[level] = chosen
                i, j = pending
                passes = first or pending_ped < base or pending_ped < col_thr[i] or pending_ped < row_thr[j]
            else:
                relevant = list(range(qm))
                for j in range(1, size):
                    pb = bits_of[path[j]]
                    relevant += [j * qm + q for q in range(qm) if pb[q] != ml[j * qm + q]]
                passes = first or any(pending_ped < lamp[b] for b in relevant)

            if passes and level > 0:
                rule = "descend"
                path[level] = sym
                peds[level] = pending_ped
                level -= 1
                levels[level] = Level(center(path, level), diag[level], qm)
                levels[level].take(0, 0)
                pending = (0, 0)
                pending_ped = add(peds[level + 1], levels[level].increment(0, 0))
            elif passes:
                rule = "leaf"
                before = list(lam)
                d_old, m_old = d_ml, list(ml)
                d_ml = leaf_update(levels[0], sym, pending_ped, peds[1] if size > 1 else 0, path,
                                   d_ml, ml, lam, qm, first)
                if sphere is not None:
                    radius_update(sphere, scheme, rho, armed, first, d_old, m_old, d_ml, ml, before, lam)
                move_up = True
            elif level > 0:
                rule = "skip"
                if cand[level] is not None:
                    pending, pending_ped = candidate_ped(level)
                else:
                    move_up = True
            else:
                rule = "up"
                move_up = True

        trace.append(Turn(entry_level, rule, sym, entry_ped, *cleared))
        if move_up:
            if level == size - 1:
                exhausted = True
            else:
                level += 1
                path[level] = None
                pending, pending_ped = candidate_ped(level)

        if exhausted:
            ending = "done"
            break
        if nodes == grant:
            ending = "nlim" if node_limit is None else "grant"
            break

    return Result(nodes=nodes, ending=ending, d_ml=d_ml, ml_bits=ml, lam=lam, trace=trace, grant=grant,
                  rho=rho, armed=armed)


def leaf_update(state, sym, d, parent_ped, path, d_ml, ml, lam, qm, first):
    size = len(path)
    bits_of = hm.SYMBOL_BITS[qm]
    leaf_bits = list(bits_of[sym])
    for j in range(1, size):
        leaf_bits.extend(bits_of[path[j]])

    # Counter-symbol distance of every level-0 bit
    side = state.side
    amps = range(-(side - 1), side, 2)
    t, u = sym
    a_x = hm.dist1(state.e[0], state.r, t)
    b_x = hm.dist1(state.e[1], state.r, u)
    counter = []
    for q in range(qm):
        if q % 2 == 0:
            best = min(hm.dist1(state.e[0], state.r, a) for a in amps
                       if hm.symbol_bits(qm, a, u)[q] != leaf_bits[q])
            counter.append(add(parent_ped, best, b_x))
        else:
            best = min(hm.dist1(state.e[1], state.r, a) for a in amps
                       if hm.symbol_bits(qm, t, a)[q] != leaf_bits[q])
            counter.append(add(parent_ped, a_x, best))

    if first or d < d_ml:
        for b, bit in enumerate(leaf_bits):
            if bit != ml[b]:
                lam[b] = d_ml
        ml[:] = leaf_bits
        d_ml = d
        for q in range(qm):
            lam[q] = min(lam[q], counter[q])
    else:
        for b, bit in enumerate(leaf_bits):
            if bit != ml[b]:
                lam[b] = min(lam[b], d)
            elif b < qm:
                lam[b] = min(lam[b], counter[b])
    return d_ml


def radius_update(sphere, scheme, rho, armed, first, d_old, m_old, d_new, ml, before, lam):
    count = len(rho)
    if first:
        armed[:] = [True] * count
        return
    if d_new < d_old:
        hit = {sphere[b] for b in range(len(ml)) if ml[b] != m_old[b]}
        for s in range(count):
            if s in hit:
                rho[s] = d_old - d_new
                armed[s] = False
            elif scheme == 2:
                armed[s] = True
        return
    # Counter-Babai point of an armed sphere, unless its nearest lowered bit ties with D
    for s in range(count):
        down = [lam[b] for b in range(len(lam)) if sphere[b] == s and lam[b] < before[b]]
        if armed[s] and down and min(down) > d_new:
            rho[s] = min(down) - d_new
            armed[s] = False


def engine_lam(res, qm, layers, radius_mode):
    sphere, _ = spheres_of(radius_mode, layers, qm)
    if sphere is None:
        return list(res.lam)
    return [value if value == DMAX else min(value, add(res.d_ml, res.rho[sphere[b]]))
            for b, value in enumerate(res.lam)]
