"""Engine loads built from the reference model's QR and rotation."""

from dataclasses import dataclass

import hsd_model as hm
from hsd_channel import noise_variance, random_re
from hsd_pack import pack, zero

TIME_MASK = (1 << 24) - 1


@dataclass
class Case:
    name: str
    qr: object
    rot: object
    qm: int
    layers: int
    radius_mode: int
    unlimited: bool
    grant: int
    cap: int
    seq: int
    arrival: int = 0
    finish_by: int = 0
    avg: int = 0  # 0 takes min(cap, 64)


def make_case(rng, seq, layers, qm, radius_mode=0, snr_db=20.0, grant=None, cap=512,
              H=None, y=None, order_mode=0, frac=1, clip=64, name="random"):
    if y is None:
        H, _, y, nv, _ = random_re(rng, layers, qm, snr_db, H=H)
    else:
        nv = hm.nv_field(noise_variance(layers, 2048.0, snr_db))
    qr = hm.qr_group(H, layers, order_mode)
    rot = hm.rotate(qr, y, nv, qm, frac, clip)
    unlimited = grant is None
    return Case(name, qr, rot, qm, layers, radius_mode, unlimited,
                hm.NODE_LIMIT if unlimited else grant, cap, seq)


def _cplx(pair):
    return {"re": pair[0], "im": pair[1]}


def load_bits(case):
    L = case.layers
    tag = zero("re_tag_t")
    tag["seq"] = case.seq & 0xFFFF
    tag["index"] = case.seq & 0xFFFF
    tag["arrival"] = case.arrival & TIME_MASK
    tag["alloc"] = case.seq & 0xF
    tag["grp"] = (case.seq >> 4) & 0xF
    cfg = tag["cfg"]
    cfg["layers"] = L
    cfg["qm"] = case.qm
    cfg["radius_mode"] = case.radius_mode
    cfg["unlimited"] = int(case.unlimited)
    cfg["frac"] = 1
    cfg["avg"] = case.avg or min(case.cap, 64)
    cfg["cap"] = case.cap
    cfg["clip"] = 64

    rot = zero("rot_out_t")
    rot["tag"] = tag
    for k in range(L):
        rot["yh"][k] = _cplx(case.rot.yh[k])
        rot["babai"][k] = {"i": case.rot.babai[k][0], "q": case.rot.babai[k][1]}
        rot["e"][k] = _cplx(case.rot.e[k])
        rot["ped"][k] = case.rot.ped[k]
    rot["invn"] = case.rot.invn
    rot["lsh"] = case.rot.lsh
    rot["rclip"] = case.rot.rclip

    rent = zero("rentry_t")
    rent["grp"] = tag["grp"]
    rent["layers"] = L
    rent["sh"] = case.qr.sh
    for k in range(L):
        rent["order"][k] = case.qr.order[k]
    rent["zdiag"] = sum(1 << k for k in range(L) if case.qr.zdiag[k])
    for k in range(L):
        for j in range(L):
            rent["r"][k][j] = _cplx(case.qr.R[k][j])

    load = {"rot": rot, "rent": rent, "grant": case.grant,
            "finish_by": case.finish_by & TIME_MASK, "cap_eff": case.cap}
    return pack("eng_load_t", load)


def expected(case, nodes=None, grant=None):
    limit = nodes if nodes is not None else (None if case.unlimited else grant or case.grant)
    return hm.search(case.qr, case.rot, case.qm, case.radius_mode, limit)


def compact_lam(res, case):
    lam = list(res.lam) + [hm.DMAX] * (32 - len(res.lam))
    bits = sum(b << i for i, b in enumerate(res.ml_bits))
    return lam, bits
