import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import hsd_lookahead
import hsd_model as model
import hsd_pack as hp
from hsd_channel import noise_variance, random_channel, random_symbols, received

PERIOD_NS = 2.604
MAX_LAYERS = hp.param("MAX_LAYERS")
NUM_ANT = hp.param("NUM_ANT")
GRP_ENTRIES = hp.param("RSTORE_ENTRIES")
QMS = (2, 4, 6, 8)
LATENCY_MAX = 16
PATH_STAGE = 4
RATE_CYCLES = 2
COST_MAX = (1 << hp.param("COST_W")) - 1
LLR_BYTES = hp.param("MAX_BITS")


# STIMULUS


@dataclass
class Group:
    grp: int
    layers: int
    qm: int
    H: list = None
    qr: object = None
    value: dict = None
    res: list = field(default_factory=list)


@dataclass
class Re:
    value: dict
    expected: dict
    accepted: int = -1
    waited: int = 0
    group: Group = None
    path: dict = None  # look-ahead FIFO entry, for a soft RE of two or more layers


def rand_signed(rng, width):
    return rng.randint(-(1 << (width - 1)), (1 << (width - 1)) - 1)


def random_h(rng, nrng, layers, qm):
    scale = rng.choice([2048.0, 2048.0, 600.0, 40.0, 9000.0, 40000.0])
    H = random_channel(nrng, layers, qm, scale)
    kind = rng.random()
    if kind < 0.12 and layers > 1:
        # Two equal columns make a zero diagonal in the later of the two
        src, dst = rng.sample(range(layers), 2)
        for a in range(NUM_ANT):
            H[a][dst] = H[a][src]
    elif kind < 0.22:
        col = rng.randrange(layers)
        for a in range(NUM_ANT):
            H[a][col] = (0, 0)
    elif kind < 0.25:
        H = [[(0, 0)] * layers for _ in range(NUM_ANT)]
    return H


def group_value(rng, grp, qr, junk):
    """QR output record; with junk, the parts that rotation must ignore are random."""
    size = qr.layers

    def filler(width):
        return rand_signed(rng, width) if junk else 0

    value = hp.zero("qr_out_t")
    rent = value["rent"]
    rent["grp"] = grp
    rent["layers"] = size
    rent["sh"] = qr.sh
    rent["order"] = list(qr.order) + [rng.randrange(MAX_LAYERS) if junk else 0 for _ in range(MAX_LAYERS - size)]
    rent["zdiag"] = sum(1 << k for k, flag in enumerate(qr.zdiag) if flag)
    for k in range(MAX_LAYERS):
        for j in range(MAX_LAYERS):
            if k < size and j < size and j >= k:
                re, im = qr.R[k][j]
                if j == k:
                    im = filler(20)
            else:
                re, im = filler(20), filler(20)
            rent["r"][k][j] = {"re": re, "im": im}
        for a in range(NUM_ANT):
            if k < size:
                re, im = qr.W[k][a]
            else:
                re, im = filler(20), filler(20)
            value["w"][k][a] = {"re": re, "im": im}
    return value


def random_nv(rng, layers):
    kind = rng.random()
    if kind < 0.5:
        return model.nv_field(noise_variance(layers, 2048.0, rng.uniform(-5.0, 40.0)))
    if kind < 0.6:
        return rng.randrange(16) << 12
    if kind < 0.7:
        return rng.randrange(1, 8)
    return rng.randrange(1 << 16)


def random_y(rng, nrng, H, layers, qm, nv):
    if rng.random() < 0.3:
        return [(rand_signed(rng, 16), rand_signed(rng, 16)) for _ in range(NUM_ANT)]
    sigma2 = model.nv_sigma2(nv)
    return received(nrng, H, random_symbols(nrng, layers, qm), min(sigma2, 1e9))


def random_la(rng, nbytes, junk):
    """A priori bytes in output order, byte 0 first; with junk, the bytes past the RE's count are random too."""
    kind = rng.random()
    values = []
    for _ in range(nbytes):
        if kind < 0.15:
            values.append(rng.choice([-128, -127, 127, 0, 1, -1]))
        else:
            values.append(rng.randint(-128, 127))
    values += [rng.randint(-128, 127) if junk else 0 for _ in range(LLR_BYTES - nbytes)]
    return sum((v & 0xFF) << (8 * n) for n, v in enumerate(values))


def la_bytes(la):
    return [((la >> (8 * n)) & 0xFF) - (256 if (la >> (8 * n)) & 0x80 else 0) for n in range(LLR_BYTES)]


def make_soft(rng, value, soft_rate, zapr_rate, junk_rate):
    """Turns an RE soft at soft_rate; every other RE may carry junk a priori bytes that rotation must ignore."""
    tag = value["tag"]
    cfg = tag["cfg"]
    nbytes = cfg["layers"] * cfg["qm"]
    if rng.random() < soft_rate:
        cfg["soft_en"] = 1
        cfg["post"] = rng.randint(0, 1)
        cfg["apr_frac"] = rng.randint(0, 3)
        tag["zapr"] = int(rng.random() < zapr_rate)
        value["la"] = random_la(rng, nbytes, rng.random() < junk_rate)
    elif rng.random() < junk_rate:
        value["la"] = random_la(rng, nbytes, True)


def re_value(rng, seq, grp, layers, qm, first, last, erased, y, nv):
    value = hp.zero("rx_re_t")
    tag = value["tag"]
    cfg = tag["cfg"]
    cfg.update(
        layers=layers,
        qm=qm,
        radius_mode=rng.randint(0, 1),
        unlimited=rng.randint(0, 1),
        stat_en=rng.randint(0, 1),
        frac=rng.randint(0, 3),
        avg=rng.randint(layers, 512),
        clip=rng.randint(1, 127),
    )
    cfg["cap"] = rng.randint(cfg["avg"], 512)
    tag.update(
        seq=seq & 0xFFFF,
        alloc=rng.randrange(16),
        grp=grp,
        index=rng.randrange(1 << 16),
        first_in_group=int(first),
        last_in_group=int(last),
        last_in_alloc=rng.randint(0, 1),
        erased=int(erased),
        arrival=rng.randrange(1 << 24),
    )
    value["y"] = [{"re": re, "im": im} for re, im in y]
    value["nv"] = nv
    return value


def apriori_costs(qr, la, qm, nv, frac_a):
    """Cost a_b and preferred bit p_b of every bit, indexed by level, by the specification's formula."""
    nv_m = (nv & 0xFFF) or 1
    nv_e = (nv >> 12) & 0xF
    level_la = [la[qr.order[k] * qm + q] for k in range(qr.layers) for q in range(qm)]
    costs = []
    prefer = []
    for value in level_la:
        magnitude = min(127, abs(value))
        scaled = (magnitude * nv_m * (1 << (nv_e + 2 * qr.sh)) + (1 << (15 + frac_a))) >> (16 + frac_a)
        costs.append(min(COST_MAX, scaled))
        prefer.append(int(value < 0))
    return costs, prefer


def cost_tables(costs, prefer, qm, layers):
    """cI_k and cQ_k of every amplitude, indexed like model.amplitudes(), from the NR labels of the model."""
    amps = model.amplitudes(qm)
    tables = ([], [])
    for k in range(layers):
        for part in (0, 1):
            table = []
            for amp in amps:
                bits = model.symbol_bits(qm, amp, amp)
                table.append(sum(costs[k * qm + q] for q in range(part, qm, 2) if bits[q] != prefer[k * qm + q]))
            tables[part].append(table)
    return tables


def leaf_pick(x, r, qm, table):
    """Amplitude of smallest A(t) + c(t), ties to the earlier one in zigzag order, and that sum."""
    amps = model.amplitudes(qm)
    best = None
    for amp in model.zigzag(x, r, len(amps)):
        full = model.dist1(x, r, amp) + table[amps.index(amp)]
        if best is None or full < best[1]:
            best = (amp, full)
    return best


def soft_descent(qr, rot, qm, costs, prefer):
    """The first descent with symbol costs in the partial distances and the soft leaf at level 0."""
    tables = cost_tables(costs, prefer, qm, qr.layers)
    amps = model.amplitudes(qm)
    syms = list(rot.babai)
    peds = [0] * (qr.layers + 1)
    for k in range(qr.layers - 1, 0, -1):
        r = qr.R[k][k][0]
        cost = tables[0][k][amps.index(syms[k][0])] + tables[1][k][amps.index(syms[k][1])]
        peds[k] = min(model.DMAX, peds[k + 1] + model.increment(rot.e[k], r, *syms[k]) + cost)
    r = qr.R[0][0][0]
    amp_i, full_i = leaf_pick(rot.e[0][0], r, qm, tables[0][0])
    amp_q, full_q = leaf_pick(rot.e[0][1], r, qm, tables[1][0])
    syms[0] = (amp_i, amp_q)
    peds[0] = min(model.DMAX, peds[1] + full_i + full_q)
    return syms, peds[:qr.layers]


def path_descent(qr, rot, qm, costs, prefer, path):
    """Centers and partial distances with costs along a given path of levels L-1 to 1, and the soft leaf."""
    size = qr.layers
    tables = cost_tables(costs, prefer, qm, size)
    amps = model.amplitudes(qm)
    syms = [None] * size
    centers = [None] * size
    peds = [0] * (size + 1)
    for k in range(size - 1, -1, -1):
        e_re, e_im = rot.yh[k]
        for j in range(k + 1, size):
            p = model.cmul(qr.R[k][j], syms[j])
            e_re -= p[0]
            e_im -= p[1]
        centers[k] = (e_re, e_im)
        r = qr.R[k][k][0]
        if k == 0:
            syms[0] = (leaf_pick(e_re, r, qm, tables[0][0])[0], leaf_pick(e_im, r, qm, tables[1][0])[0])
        else:
            syms[k] = path[k]
        t, u = syms[k]
        cost = tables[0][k][amps.index(t)] + tables[1][k][amps.index(u)]
        peds[k] = min(model.DMAX, peds[k + 1] + model.increment(centers[k], r, t, u) + cost)
    return syms, centers, peds[:size]


def takes_path(value):
    cfg = value["tag"]["cfg"]
    return bool(cfg["soft_en"]) and cfg["layers"] >= 2


def rotation_inputs(group, re):
    cfg = re["tag"]["cfg"]
    y = [(ant["re"], ant["im"]) for ant in re["y"]]
    return model.rotate(group.qr, y, re["nv"], cfg["qm"], cfg["frac"], cfg["clip"])


def searched_costs(group, re):
    """Costs and preferred bits by level; zero unless the RE is soft with its a priori bytes."""
    tag = re["tag"]
    cfg = tag["cfg"]
    bits = group.layers * cfg["qm"]
    if not cfg["soft_en"] or tag["zapr"]:
        return [0] * bits, [0] * bits
    return apriori_costs(group.qr, la_bytes(re["la"]), cfg["qm"], re["nv"], cfg["apr_frac"])


def model_path(group, re):
    """The reference model's look-ahead path and the descent along it, with zero a priori for a ZAPR RE."""
    tag = re["tag"]
    cfg = tag["cfg"]
    qm = cfg["qm"]
    y = [(ant["re"], ant["im"]) for ant in re["y"]]
    above = hsd_lookahead.lookahead(group.H, y, re["nv"], group.layers, qm, group.qr.order, la_bytes(re["la"]),
                                    cfg["apr_frac"], zapr=bool(tag["zapr"]))
    costs, prefer = searched_costs(group, re)
    return hsd_lookahead.along_path(group.qr, rotation_inputs(group, re), qm, above, costs, prefer)


def choose_path(rng, group, re):
    """FIFO entry of a soft RE: zeros for an erased one, else the model's look-ahead path or any legal path."""
    entry = hp.zero("la_path_t")
    tag = re["tag"]
    entry["seq"] = tag["seq"]
    if tag["erased"]:
        return entry
    layers = tag["cfg"]["layers"]
    if rng.random() < 0.5:
        path = model_path(group, re).path
    else:
        amps = model.amplitudes(tag["cfg"]["qm"])
        path = [(rng.choice(amps), rng.choice(amps)) for _ in range(layers)]
    for k in range(1, layers):
        entry["path"][k - 1] = {"i": path[k][0], "q": path[k][1]}
    return entry


def entry_path(entry, layers):
    return [None] + [(entry["path"][k - 1]["i"], entry["path"][k - 1]["q"]) for k in range(1, layers)]


def expected_out(group, re, path=None):
    """Rotation output predicted by the reference model; erased REs leave only their tag."""
    tag = re["tag"]
    out = hp.zero("rot_out_t")
    out["tag"] = tag
    if tag["erased"]:
        return out
    cfg = tag["cfg"]
    qm = cfg["qm"]
    rot = rotation_inputs(group, re)
    babai, centers, ped = rot.babai, rot.e, rot.ped
    costs, prefer = searched_costs(group, re)
    if takes_path(re):
        babai, centers, ped = path_descent(group.qr, rot, qm, costs, prefer, entry_path(path, group.layers))
    elif cfg["soft_en"] and not tag["zapr"]:
        babai, ped = soft_descent(group.qr, rot, qm, costs, prefer)
    if cfg["soft_en"] and not tag["zapr"]:
        out["cost"][:len(costs)] = costs
        out["prefer"] = sum(bit << b for b, bit in enumerate(prefer))
        out["la"] = re["la"]
    for k in range(group.layers):
        out["yh"][k] = {"re": rot.yh[k][0], "im": rot.yh[k][1]}
        out["babai"][k] = {"i": babai[k][0], "q": babai[k][1]}
        out["e"][k] = {"re": centers[k][0], "im": centers[k][1]}
        out["ped"][k] = ped[k]
    out["invn"] = rot.invn
    out["lsh"] = rot.lsh
    out["rclip"] = rot.rclip
    return out


def make_re(path_rng, group, value):
    """An RE with its expected output, and its FIFO entry when it takes a path."""
    path = None
    if takes_path(value):
        path = choose_path(path_rng, group, value) if group else hp.zero("la_path_t") | {"seq": value["tag"]["seq"]}
    return Re(value, expected_out(group, value, path), group=group, path=path)


def make_traffic(rng, num_groups, sizes=(1, 2, 3, 4, 6, 12), layers=None, qm=None, erase_rate=0.0,
                 stray_rate=0.0, junk_rate=0.5, soft_rng=None, soft_rate=0.5, zapr_rate=0.1):
    """Groups with their REs in input order; stray erased REs belong to groups that never got W.

    With soft_rng, REs turn soft and the others carry junk a priori bytes, drawn from soft_rng so that the
    rest of the traffic is the same as without it.
    """
    nrng = np.random.default_rng(rng.randrange(1 << 32))
    groups = []
    res = []
    seq = 0
    for number in range(num_groups):
        size_l = layers or rng.randint(1, MAX_LAYERS)
        size_q = qm or rng.choice(QMS)
        H = random_h(rng, nrng, size_l, size_q)
        group = Group(grp=number % GRP_ENTRIES, layers=size_l, qm=size_q, H=H)
        group.qr = model.qr_group(H, size_l, rng.randint(0, 1))
        group.value = group_value(rng, group.grp, group.qr, rng.random() < junk_rate)
        groups.append(group)
        if rng.random() < stray_rate:
            for _ in range(rng.randint(1, 3)):
                y = [(rand_signed(rng, 16), rand_signed(rng, 16)) for _ in range(NUM_ANT)]
                value = re_value(rng, seq, rng.randrange(GRP_ENTRIES), size_l, size_q, False, False, True, y,
                                 rng.randrange(1 << 16))
                if soft_rng:
                    make_soft(soft_rng, value, soft_rate, zapr_rate, junk_rate)
                res.append(make_re(soft_rng, None, value))
                seq += 1
        count = rng.choice(sizes)
        for index in range(count):
            nv = random_nv(rng, size_l)
            y = random_y(rng, nrng, H, size_l, size_q, nv)
            erased = rng.random() < erase_rate
            value = re_value(rng, seq, group.grp, size_l, size_q, index == 0, index == count - 1, erased, y, nv)
            if soft_rng:
                make_soft(soft_rng, value, soft_rate, zapr_rate, junk_rate)
            res.append(make_re(soft_rng, group, value))
            seq += 1
    return groups, res


# HARNESS


def diff_fields(expected, got, path="rot"):
    if isinstance(expected, dict):
        out = []
        for name in expected:
            out += diff_fields(expected[name], got[name], f"{path}.{name}")
        return out
    if isinstance(expected, list):
        out = []
        for index, (exp_item, got_item) in enumerate(zip(expected, got)):
            out += diff_fields(exp_item, got_item, f"{path}[{index}]")
        return out
    return [] if expected == got else [f"{path}: expected {expected}, got {got}"]


class Harness:
    def __init__(self, dut, rng, in_gap=0.0, qr_gap=0.0, out_stall=0.0, path_gap=0.0):
        self.dut = dut
        self.rng = rng
        self.in_gap = in_gap
        self.qr_gap = qr_gap
        self.out_stall = out_stall
        self.path_gap = path_gap
        self.path_task = None
        self.cycle = 0
        self.pending = deque()
        self.received = 0
        self.latencies = []
        self.out_cycles = []
        self.errors = []

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self._count())
        dut.ingest_rotate_valid.value = 0
        dut.qr_rotate_valid.value = 0
        dut.dispatch_rotate_ready.value = 0
        dut.ingest_rotate_re.value = 0
        dut.qr_rotate_group.value = 0
        dut.la_rotate_valid.value = 0
        dut.la_rotate_path.value = 0
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await ReadOnly()
            assert int(dut.rotate_ingest_ready.value) == 0, "RE ready in reset"
            assert int(dut.rotate_qr_ready.value) == 0, "group ready in reset"
            assert int(dut.rotate_dispatch_valid.value) == 0, "output valid in reset"
            assert int(dut.rotate_la_ready.value) == 0, "path ready in reset"
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def offer(self, valid, data, ready, value, gap):
        """Offers one item after random gaps and returns once it is taken."""
        dut = self.dut
        while self.rng.random() < gap:
            valid.value = 0
            await RisingEdge(dut.clk)
        valid.value = 1
        data.value = value
        while True:
            await ReadOnly()
            fire = int(ready.value) == 1
            await RisingEdge(dut.clk)
            if fire:
                return

    async def drive_groups(self, groups):
        dut = self.dut
        for group in groups:
            await self.offer(dut.qr_rotate_valid, dut.qr_rotate_group, dut.rotate_qr_ready,
                             hp.pack("qr_out_t", group.value), self.qr_gap)
        dut.qr_rotate_valid.value = 0

    async def drive_paths(self, res):
        """The look-ahead FIFO: one entry per soft RE of two or more layers, in order, with random gaps."""
        dut = self.dut
        for re in res:
            if re.path is not None:
                await self.offer(dut.la_rotate_valid, dut.la_rotate_path, dut.rotate_la_ready,
                                 hp.pack("la_path_t", re.path), self.path_gap)
                dut.la_rotate_valid.value = 0

    async def drive_res(self, res, spacing=0):
        """Offers REs in order; with spacing, the next RE is offered that many cycles after the last offer."""
        dut = self.dut
        self.path_task = cocotb.start_soon(self.drive_paths(res))
        for re in res:
            while spacing == 0 and self.rng.random() < self.in_gap:
                dut.ingest_rotate_valid.value = 0
                await RisingEdge(dut.clk)
            dut.ingest_rotate_valid.value = 1
            dut.ingest_rotate_re.value = hp.pack("rx_re_t", re.value)
            offered = self.cycle
            while True:
                await ReadOnly()
                fire = int(dut.rotate_ingest_ready.value) == 1
                if fire:
                    re.accepted = self.cycle
                    re.waited = self.cycle - offered
                    self.pending.append(re)
                await RisingEdge(dut.clk)
                if fire:
                    break
            dut.ingest_rotate_valid.value = 0
            for _ in range(max(0, spacing - 1)):
                await RisingEdge(dut.clk)
        dut.ingest_rotate_valid.value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            dut.dispatch_rotate_ready.value = 0 if self.rng.random() < self.out_stall else 1
            await ReadOnly()
            if int(dut.rotate_dispatch_valid.value) and int(dut.dispatch_rotate_ready.value):
                got = hp.unpack("rot_out_t", dut.rotate_dispatch_re.value.to_unsigned())
                if not self.pending:
                    self.errors.append(f"cycle {self.cycle}: output with no RE pending")
                else:
                    re = self.pending.popleft()
                    diffs = diff_fields(re.expected, got)
                    if diffs:
                        self.errors.append(f"seq {re.value['tag']['seq']}: " + "; ".join(diffs[:6]))
                    self.latencies.append(self.cycle - re.accepted)
                    self.out_cycles.append(self.cycle)
                self.received += 1
            await RisingEdge(dut.clk)

    async def wait_done(self, total, limit):
        for _ in range(limit):
            if self.received >= total:
                break
            await RisingEdge(self.dut.clk)
        assert self.received == total, f"{self.received} of {total} REs left rotation"
        assert not self.errors, f"{len(self.errors)} mismatches, first: " + " | ".join(self.errors[:4])


# TESTS


@cocotb.test()
async def random_traffic(dut):
    """Random groups and REs against the model, with backpressure on every port."""
    rng = random.Random(cocotb.RANDOM_SEED)
    groups, res = make_traffic(rng, 300, erase_rate=0.05, stray_rate=0.05)
    harness = Harness(dut, rng, in_gap=0.3, qr_gap=0.5, out_stall=0.3)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))
    dut._log.info("random traffic: %d groups, %d REs, latency %d to %d cycles", len(groups), len(res),
                  min(harness.latencies), max(harness.latencies))


@cocotb.test()
async def modulations_and_layers(dut):
    """Every layer count and modulation, with long groups and a stalling sink."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    groups = []
    res = []
    for layers in range(1, MAX_LAYERS + 1):
        for qm in QMS:
            part_groups, part_res = make_traffic(rng, 6, sizes=(4, 6, 12), layers=layers, qm=qm)
            groups += part_groups
            res += part_res
    harness = Harness(dut, rng, in_gap=0.1, qr_gap=0.2, out_stall=0.5)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))


@cocotb.test()
async def rate_and_latency(dut):
    """One RE every 2 cycles at 4 layers and 256-QAM is taken without a stall and leaves within 16 cycles."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    soft_rng = random.Random(cocotb.RANDOM_SEED + 12)
    for size, soft_rate in ((4, 0.0), (12, 0.0), (4, 1.0), (12, 0.5)):
        groups, res = make_traffic(rng, 24, sizes=(size,), layers=4, qm=8, junk_rate=0.0,
                                   soft_rng=soft_rng if soft_rate else None, soft_rate=soft_rate, zapr_rate=0.0)
        harness = Harness(dut, rng)
        await harness.start(clock=size == 4 and soft_rate == 0.0)
        monitor = cocotb.start_soon(harness.monitor())
        cocotb.start_soon(harness.drive_groups(groups))
        # Let the first group reach rotation before the REs start
        await ClockCycles(dut.clk, 4)
        await harness.drive_res(res, spacing=RATE_CYCLES)
        await harness.wait_done(len(res), 40 * len(res))
        stalls = sum(1 for re in res if re.waited)
        span = res[-1].accepted - res[0].accepted
        gaps = {b - a for a, b in zip(harness.out_cycles, harness.out_cycles[1:])}
        dut._log.info("group size %d, soft share %.1f: %d REs accepted in %d cycles, latency %d to %d, output gaps %s",
                      size, soft_rate, len(res), span, min(harness.latencies), max(harness.latencies), sorted(gaps))
        assert stalls == 0, f"{stalls} REs waited for rotation"
        assert span == RATE_CYCLES * (len(res) - 1)
        assert gaps == {RATE_CYCLES}, f"output spacing {sorted(gaps)}"
        assert max(harness.latencies) <= LATENCY_MAX, f"latency {max(harness.latencies)}"
        monitor.cancel()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic empties rotation, and an RE offered in the first cycle after it goes through."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    groups, res = make_traffic(rng, 20)
    harness = Harness(dut, rng, in_gap=0.2, qr_gap=0.3, out_stall=0.2)
    await harness.start()
    monitor = cocotb.start_soon(harness.monitor())
    group_task = cocotb.start_soon(harness.drive_groups(groups))
    re_task = cocotb.start_soon(harness.drive_res(res))
    await ClockCycles(dut.clk, 60)
    group_task.cancel()
    re_task.cancel()
    monitor.cancel()
    dut.ingest_rotate_valid.value = 0
    dut.qr_rotate_valid.value = 0
    assert harness.received > 0 and harness.pending, "reset did not fall in mid-traffic"
    await harness.reset(cycles=4)

    # Fresh traffic offered from the first cycle after reset
    groups, res = make_traffic(rng, 30, erase_rate=0.05)
    after = Harness(dut, rng, in_gap=0.2, qr_gap=0.2, out_stall=0.2)
    cocotb.start_soon(after._count())
    cocotb.start_soon(after.monitor())
    cocotb.start_soon(after.drive_groups(groups))
    cocotb.start_soon(after.drive_res(res))
    await after.wait_done(len(res), 40 * len(res))


@cocotb.test()
async def rclip_floor(dut):
    """A clip level finer than one metric unit gives RCLIP = 1."""
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    nrng = np.random.default_rng(rng.randrange(1 << 32))
    layers, qm, clip, frac = 1, 2, 127, 1
    nv_m, nv_e = 1, 0
    nv = nv_e << 12 | nv_m
    H = [[(30000, 0)], [(0, 0)], [(0, 0)], [(0, 0)]]
    group = Group(grp=0, layers=layers, qm=qm, H=H)
    group.qr = model.qr_group(H, layers, model.ORDER_NATURAL)
    group.value = group_value(rng, group.grp, group.qr, False)
    assert group.qr.sh == 1
    unfloored = (clip * nv_m * (1 << (nv_e + 2 * group.qr.sh))) >> (16 + frac)
    assert unfloored == 0

    res = []
    count = 6
    for index in range(count):
        y = received(nrng, H, random_symbols(nrng, layers, qm), 1.0)
        value = re_value(rng, index, group.grp, layers, qm, index == 0, index == count - 1, False, y, nv)
        value["tag"]["cfg"].update(clip=clip, frac=frac, radius_mode=1)
        re = Re(value, expected_out(group, value))
        assert re.expected["rclip"] == 1
        res.append(re)

    harness = Harness(dut, rng)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups([group]))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))


# SOFT INPUT


def refresh(re):
    re.expected = expected_out(re.group, re.value, re.path)


@cocotb.test()
async def soft_random_traffic(dut):
    """Soft, ZAPR, hard and erased REs mixed, hard REs with junk a priori bytes, with backpressure on every port."""
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    soft_rng = random.Random(cocotb.RANDOM_SEED + 15)
    groups, res = make_traffic(rng, 300, erase_rate=0.05, stray_rate=0.05, soft_rng=soft_rng)
    kinds = {(re.value["tag"]["cfg"]["soft_en"], re.value["tag"]["zapr"], re.value["tag"]["erased"]) for re in res}
    assert {(1, 0, 0), (1, 1, 0), (0, 0, 0), (1, 0, 1)} <= kinds, f"missing kinds of RE: {sorted(kinds)}"
    harness = Harness(dut, rng, in_gap=0.3, qr_gap=0.5, out_stall=0.3, path_gap=0.5)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))


@cocotb.test()
async def soft_every_mode(dut):
    """Costs, preferred bits and the soft descent for every layer count, modulation and FA."""
    rng = random.Random(cocotb.RANDOM_SEED + 6)
    soft_rng = random.Random(cocotb.RANDOM_SEED + 16)
    groups = []
    res = []
    for layers in range(1, MAX_LAYERS + 1):
        for qm in QMS:
            part_groups, part_res = make_traffic(rng, 4, sizes=(4, 6), layers=layers, qm=qm, soft_rng=soft_rng,
                                                 soft_rate=1.0, zapr_rate=0.0)
            for index, re in enumerate(part_res):
                re.value["tag"]["cfg"]["apr_frac"] = index % 4
                refresh(re)
            groups += part_groups
            res += part_res
    harness = Harness(dut, rng, in_gap=0.1, qr_gap=0.2, out_stall=0.3, path_gap=0.3)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))


def tiny_group(rng, grp, layers, qm):
    """A group whose largest channel part is 1, so its exponent sh is 15."""
    H = [[(rng.choice([-1, 0, 1]), rng.choice([-1, 0, 1])) for _ in range(layers)] for _ in range(NUM_ANT)]
    H[0][0] = (1, 0)
    group = Group(grp=grp, layers=layers, qm=qm, H=H)
    group.qr = model.qr_group(H, layers, model.ORDER_NATURAL)
    group.value = group_value(rng, grp, group.qr, False)
    return group, H


@cocotb.test()
async def cost_extremes(dut):
    """Costs at saturation, -128, nv_m = 0, every FA, and the rounding of the smallest costs."""
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    nrng = np.random.default_rng(rng.randrange(1 << 32))
    groups = []
    res = []
    seq = 0
    cases = []
    # Largest scale: sh = 15 and nv_e = 15
    for frac_a in range(4):
        cases.append(("tiny", 4, 8, 15 << 12 | 4095, frac_a, [127, -128, -127, 1, -1, 0, 64, -64]))
    # nv_m = 0 is taken as 1, and small scales round to 0 or 1
    for nv in (0, 1, 15 << 12, 1 << 12 | 3):
        for frac_a in range(4):
            cases.append(("normal", 2, 4, nv, frac_a, [1, -1, 2, -2, 3, -128, 127, 0]))
    # A cost of exactly one half unit rounds up: |L_A| 2^(nv_e + 2 sh) = 2^(15 + FA)
    for frac_a in range(4):
        cases.append(("half", 1, 2, (11 + frac_a) << 12 | 1, frac_a, [1, -1]))
    for number, (kind, layers, qm, nv, frac_a, pattern) in enumerate(cases):
        grp = number % GRP_ENTRIES
        if kind == "tiny":
            group, H = tiny_group(rng, grp, layers, qm)
            assert group.qr.sh == 15
        else:
            H = random_h(rng, nrng, layers, qm) if kind == "normal" else [[(8192, 0)], [(0, 0)], [(0, 0)], [(0, 0)]]
            group = Group(grp=grp, layers=layers, qm=qm, H=H)
            group.qr = model.qr_group(H, layers, model.ORDER_NATURAL)
            group.value = group_value(rng, grp, group.qr, False)
            if kind == "half":
                assert group.qr.sh == 2, group.qr.sh
        groups.append(group)
        count = 4
        for index in range(count):
            y = random_y(rng, nrng, H, layers, qm, 1 if nv == 0 else nv)
            value = re_value(rng, seq, grp, layers, qm, index == 0, index == count - 1, False, y, nv)
            tag = value["tag"]
            tag["cfg"].update(soft_en=1, apr_frac=frac_a)
            la = [pattern[(n + index) % len(pattern)] for n in range(layers * qm)]
            value["la"] = sum((v & 0xFF) << (8 * n) for n, v in enumerate(la))
            res.append(make_re(rng, group, value))
            seq += 1

    costs = [c for re in res for c in re.expected["cost"]]
    assert COST_MAX in costs, "no cost saturates"
    half_res = [re for re in res if re.group.layers == 1 and re.group.qr.sh == 2]
    assert half_res and all(1 in re.expected["cost"][:2] for re in half_res), "half a unit does not round up"
    harness = Harness(dut, rng, out_stall=0.2, path_gap=0.2)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))


def leaf_tie(group, re):
    """True when the leaf's smallest distance plus cost is shared by two amplitudes of one dimension."""
    value = re.value
    cfg = value["tag"]["cfg"]
    qm = cfg["qm"]
    y = [(ant["re"], ant["im"]) for ant in value["y"]]
    rot = model.rotate(group.qr, y, value["nv"], qm, cfg["frac"], cfg["clip"])
    costs, prefer = apriori_costs(group.qr, la_bytes(value["la"]), qm, value["nv"], cfg["apr_frac"])
    tables = cost_tables(costs, prefer, qm, group.layers)
    r = group.qr.R[0][0][0]
    amps = model.amplitudes(qm)
    for part in (0, 1):
        fulls = sorted(model.dist1(rot.e[0][part], r, a) + tables[part][0][n] for n, a in enumerate(amps))
        if fulls[0] == fulls[1] and any(tables[part][0]):
            return True
    return False


@cocotb.test()
async def leaf_ties(dut):
    """Leaves where two amplitudes tie on distance plus cost take the earlier one in zigzag order."""
    rng = random.Random(cocotb.RANDOM_SEED + 8)
    groups = []
    res = []
    seq = 0
    # With nv_m 2^(nv_e + 2 sh) = 2^(16 + FA) a cost equals |L_A|. This channel gives r = 2^15 and x = 4 y.re,
    # so two amplitudes beside a midpoint differ by 8 |y - y_mid| in distance, which a cost can close exactly.
    for number, qm in enumerate((2, 4, 2, 4)):
        H = [[(8192, 0)], [(0, 0)], [(0, 0)], [(0, 0)]]
        group = Group(grp=number, layers=1, qm=qm, H=H)
        group.qr = model.qr_group(H, 1, model.ORDER_NATURAL)
        group.value = group_value(rng, number, group.qr, False)
        sh = group.qr.sh
        nv = (16 - 2 * sh) << 12 | 1
        candidates = []
        for _ in range(4000):
            mid = 0 if qm == 2 else rng.choice([0, 1 << 14, -(1 << 14)])
            y = [(mid + rng.randint(-15, 15), rng.randint(-15, 15))] + [(0, 0)] * (NUM_ANT - 1)
            value = re_value(rng, 0, number, 1, qm, False, False, False, y, nv)
            value["tag"]["cfg"].update(soft_en=1, apr_frac=0)
            value["la"] = sum((8 * rng.randint(-15, 15) & 0xFF) << (8 * n) for n in range(qm))
            re = Re(value, None, group=group)
            if leaf_tie(group, re):
                candidates.append(re)
            if len(candidates) == 12:
                break
        assert candidates, f"no tie found for Qm {qm}"
        groups.append(group)
        for index, re in enumerate(candidates):
            tag = re.value["tag"]
            tag.update(seq=seq, first_in_group=int(index == 0), last_in_group=int(index == len(candidates) - 1))
            refresh(re)
            res.append(re)
            seq += 1
    dut._log.info("%d leaves with a tie", len(res))
    harness = Harness(dut, rng)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))



@cocotb.test()
async def soft_reset_in_traffic(dut):
    """A reset in mid-traffic of soft REs empties rotation, and soft REs from the first cycle after it go through."""
    rng = random.Random(cocotb.RANDOM_SEED + 10)
    soft_rng = random.Random(cocotb.RANDOM_SEED + 20)
    groups, res = make_traffic(rng, 20, soft_rng=soft_rng, soft_rate=0.8)
    harness = Harness(dut, rng, in_gap=0.2, qr_gap=0.3, out_stall=0.2, path_gap=0.3)
    await harness.start()
    monitor = cocotb.start_soon(harness.monitor())
    group_task = cocotb.start_soon(harness.drive_groups(groups))
    re_task = cocotb.start_soon(harness.drive_res(res))
    await ClockCycles(dut.clk, 60)
    group_task.cancel()
    re_task.cancel()
    harness.path_task.cancel()
    monitor.cancel()
    dut.ingest_rotate_valid.value = 0
    dut.qr_rotate_valid.value = 0
    dut.la_rotate_valid.value = 0
    assert harness.received > 0 and harness.pending, "reset did not fall in mid-traffic"
    await harness.reset(cycles=4)

    groups, res = make_traffic(rng, 30, erase_rate=0.05, soft_rng=soft_rng, soft_rate=0.8)
    after = Harness(dut, rng, in_gap=0.2, qr_gap=0.2, out_stall=0.2, path_gap=0.3)
    cocotb.start_soon(after._count())
    cocotb.start_soon(after.monitor())
    cocotb.start_soon(after.drive_groups(groups))
    cocotb.start_soon(after.drive_res(res))
    await after.wait_done(len(res), 40 * len(res))

@cocotb.test()
async def soft_lookahead_descent(dut):
    """Soft REs given the model's look-ahead paths leave with its path, centers and partial distances."""
    rng = random.Random(cocotb.RANDOM_SEED + 9)
    soft_rng = random.Random(cocotb.RANDOM_SEED + 19)
    groups = []
    res = []
    for layers in range(1, MAX_LAYERS + 1):
        for qm in QMS:
            part_groups, part_res = make_traffic(rng, 3, sizes=(4,), layers=layers, qm=qm, soft_rng=soft_rng,
                                                 soft_rate=1.0, zapr_rate=0.0)
            groups += part_groups
            res += part_res

    # Only the descent fields change, so the rest of each expected record stays as formed
    for re in res:
        ahead = model_path(re.group, re.value)
        size = re.group.layers
        if size >= 2:
            for k in range(1, size):
                re.path["path"][k - 1] = {"i": ahead.path[k][0], "q": ahead.path[k][1]}
            costs, prefer = searched_costs(re.group, re.value)
            mine = path_descent(re.group.qr, rotation_inputs(re.group, re.value), re.value["tag"]["cfg"]["qm"],
                                costs, prefer, ahead.path)
            assert mine == (ahead.path, ahead.centers, ahead.peds), "testbench descent differs from the model"
        for k in range(size):
            re.expected["babai"][k] = {"i": ahead.path[k][0], "q": ahead.path[k][1]}
            re.expected["e"][k] = {"re": ahead.centers[k][0], "im": ahead.centers[k][1]}
            re.expected["ped"][k] = ahead.peds[k]

    harness = Harness(dut, rng, in_gap=0.1, qr_gap=0.2, out_stall=0.2, path_gap=0.3)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))


@cocotb.test()
async def path_levels_above_layers(dut):
    """Symbols in a path entry's levels at and above L change nothing, because rotation never reads them."""
    rng = random.Random(cocotb.RANDOM_SEED + 13)
    soft_rng = random.Random(cocotb.RANDOM_SEED + 23)
    groups = []
    res = []
    for layers in range(2, MAX_LAYERS):
        for qm in QMS:
            part_groups, part_res = make_traffic(rng, 3, sizes=(4, 6), layers=layers, qm=qm, soft_rng=soft_rng,
                                                 soft_rate=1.0)
            groups += part_groups
            res += part_res

    # Every amplitude is odd, so each filled level differs from the zeros of a clean entry
    filled = 0
    for re in res:
        if re.path is None or re.value["tag"]["erased"]:
            continue
        amps = model.amplitudes(re.value["tag"]["cfg"]["qm"])
        for k in range(re.group.layers, MAX_LAYERS):
            re.path["path"][k - 1] = {"i": rng.choice(amps), "q": rng.choice(amps)}
        filled += 1
    assert filled >= 40, f"only {filled} entries carry symbols above L"

    harness = Harness(dut, rng, in_gap=0.1, qr_gap=0.2, out_stall=0.2, path_gap=0.3)
    await harness.start()
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 40 * len(res))


@cocotb.test()
async def path_hold(dut):
    """A late path holds the stages up to the path stage, hard REs behind it included, while the REs ahead leave on time."""
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    soft_rng = random.Random(cocotb.RANDOM_SEED + 21)
    groups, res = make_traffic(rng, 60, sizes=(2, 4, 6), erase_rate=0.1, soft_rng=soft_rng, soft_rate=0.6,
                               zapr_rate=0.2)
    assert sum(1 for re in res if re.path) > 40, "too few REs take a path"
    harness = Harness(dut, rng, path_gap=0.8)
    await harness.start()
    holds = set()
    cocotb.start_soon(watch_holds(dut, harness, holds))
    cocotb.start_soon(harness.monitor())
    cocotb.start_soon(harness.drive_groups(groups))
    cocotb.start_soon(harness.drive_res(res))
    await harness.wait_done(len(res), 60 * len(res))

    late = []
    ahead = 0
    for re, out_cycle in zip(res, harness.out_cycles):
        expected = release_cycle(re.accepted, holds)
        if out_cycle != expected:
            late.append(f"seq {re.value['tag']['seq']} left at {out_cycle}, expected {expected}")
        if any(re.accepted + PATH_STAGE < cycle < out_cycle and not hold_reaches(re.accepted, cycle, holds)
               for cycle in holds):
            ahead += 1
    held = sum(1 for latency in harness.latencies if latency > LATENCY_MAX)
    dut._log.info("%d hold cycles, %d of %d REs held past %d cycles, %d left on time ahead of a hold",
                  len(holds), held, len(res), LATENCY_MAX, ahead)
    assert held > 0, "no RE was held by a late path"
    assert ahead > 0, "no RE was ahead of a held one"
    assert not late, f"{len(late)} REs off their cycle, first: " + " | ".join(late[:4])


# PATH HOLD TIMING


async def watch_holds(dut, harness, holds):
    """Cycles in which rotation asks for a path that is not there, with the sink always ready."""
    while True:
        await ReadOnly()
        if int(dut.rotate_la_ready.value) and not int(dut.la_rotate_valid.value):
            holds.add(harness.cycle)
        await RisingEdge(dut.clk)


def stage_at(accepted, cycle, holds):
    """Stage of an RE taken in cycle accepted, when a hold stops only the stages up to the path stage."""
    stage = 0
    for now in range(accepted + 1, cycle):
        if not (now in holds and stage <= PATH_STAGE):
            stage += 1
    return stage


def hold_reaches(accepted, cycle, holds):
    return stage_at(accepted, cycle, holds) <= PATH_STAGE


def release_cycle(accepted, holds):
    """Output cycle of an RE: 16 cycles after it was taken, plus every hold while it sat at or before the path stage."""
    cycle = accepted + 1
    stage = 0
    while stage < LATENCY_MAX - 1:
        if not (cycle in holds and stage <= PATH_STAGE):
            stage += 1
        cycle += 1
    return cycle
