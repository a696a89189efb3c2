import hsd_lookahead


def expected_path(sh, H, gram, order, layers, qm, y, nv, la, apr_frac, zapr):
    """Path by level of a searched RE, from the bit-true model; a ZAPR RE takes every a priori byte as zero."""
    if not hasattr(hsd_lookahead, "record_path"):
        raise RuntimeError("the look-ahead model has no record_path")
    if zapr:
        la = [0] * len(la)
    return hsd_lookahead.record_path(sh, H, gram, order, layers, qm, y, nv, la, apr_frac, zapr)
