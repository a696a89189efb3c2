import hsd_lookahead


def expected_path(sh, H, gram, order, layers, qm, y, nv, la, apr_frac, zapr):
    """Path by level of a searched RE from the bit-true model, which forms sh and G from H as QR does.

    A ZAPR RE takes every a priori byte as zero, whatever its bytes hold.
    """
    if not hasattr(hsd_lookahead, "group_record"):
        raise RuntimeError("the look-ahead model has no group record")
    record = hsd_lookahead.group_record(H, layers)
    if (record.sh, record.gram) != (sh, gram):
        raise RuntimeError(f"the testbench's record (sh {sh}) is not the model's (sh {record.sh})")
    if zapr:
        la = [0] * len(la)
    return hsd_lookahead.lookahead(H, y, nv, layers, qm, order, la, apr_frac)
