import os
import random
import sys
from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

if os.environ.get("LA_MODEL_DIR"):
    sys.path.insert(0, os.environ["LA_MODEL_DIR"])

import hsd_lookahead as la  # noqa: E402
import hsd_model as model
import hsd_pack as hp
from hsd_channel import noise_variance, random_channel, random_symbols, received

hp.load("hsd_lookahead_pkg.sv")

PERIOD_NS = 2.604
MAX_LAYERS = hp.param("MAX_LAYERS")
NUM_ANT = hp.param("NUM_ANT")
MAX_BITS = hp.param("MAX_BITS")
G_W = hp.param("G_W")
PRE_LATENCY = hp.param("LA_PRE_LATENCY")
CHAIN_LATENCY = hp.param("LA_CHAIN_LATENCY")
Z_W = hp.param("LA_Z_W")
PRIOR_W = hp.param("LA_PRIOR_W")
DIAG_W = hp.param("LA_DIAG_W")
QMS = (2, 4, 6, 8)
IN_MIN = -(1 << 15)
IN_MAX = (1 << 15) - 1


# STIMULUS


@dataclass
class Stimulus:
    layers: int
    qm: int
    H: list
    y: list
    nv: int
    la: list  # every a priori byte the RTL sees, output order
    frac_a: int
    zapr: bool

    def model_bytes(self):
        count = self.layers * self.qm
        return [0] * count if self.zapr else self.la[:count]


def random_bytes(rng, count, kind):
    if kind == "certain":
        return [rng.choice([-128, -127, 127, 126, -126]) for _ in range(count)]
    if kind == "zero":
        return [0] * count
    if kind == "mixed":
        return [rng.choice([-128, -127, 127, 0, 1, -1, rng.randint(-128, 127)]) for _ in range(count)]
    return [rng.randint(-128, 127) for _ in range(count)]


def random_nv(rng, layers):
    # Half at a realistic SNR, the rest at the field's corners or anywhere
    if rng.random() < 0.5:
        return model.nv_field(noise_variance(layers, 2048.0, rng.uniform(-5.0, 40.0)))
    return rng.choice([rng.randrange(16) << 12, rng.randrange(1, 8), 0xFFFF, rng.randrange(1 << 16)])


def make_stimulus(rng, nrng, layers, qm, channel="random", bytes_kind="random", zapr=False, full_y=False):
    if channel == "unit":
        # Every part at one LSB takes sh to 15, and column 0 at -1 meets y at -2^15 for Z = 2^36 in chain units
        H = [[(-1, -1) if l == 0 else (rng.choice([-1, 1]), rng.choice([-1, 1])) for l in range(layers)]
             for _ in range(NUM_ANT)]
    elif channel == "zero_column":
        H = random_channel(nrng, layers, qm, rng.choice([40.0, 2048.0, 9000.0]))
        column = rng.randrange(layers)
        for a in range(NUM_ANT):
            H[a][column] = (0, 0)
    elif channel == "zero":
        H = [[(0, 0)] * layers for _ in range(NUM_ANT)]
    else:
        H = random_channel(nrng, layers, qm, rng.choice([2048.0, 2048.0, 600.0, 40.0, 9000.0, 40000.0]))
    nv = random_nv(rng, layers)
    if full_y:
        y = [(IN_MIN, IN_MIN)] * NUM_ANT
    elif rng.random() < 0.3:
        y = [(rng.randint(IN_MIN, IN_MAX), rng.randint(IN_MIN, IN_MAX)) for _ in range(NUM_ANT)]
    else:
        y = received(nrng, H, random_symbols(nrng, layers, qm), min(model.nv_sigma2(nv), 1e9))
    count = layers * qm
    data = random_bytes(rng, count, bytes_kind) + [rng.randint(-128, 127) for _ in range(MAX_BITS - count)]
    return Stimulus(layers, qm, H, y, nv, data, rng.randint(0, 3), zapr)


# PACKING


def pack_re(stim, seq):
    value = hp.zero("rx_re_t")
    tag = value["tag"]
    tag["seq"] = seq & 0xFFFF
    tag["zapr"] = int(stim.zapr)
    tag["cfg"].update(layers=stim.layers, qm=stim.qm, soft_en=1, apr_frac=stim.frac_a)
    value["y"] = [{"re": re, "im": im} for re, im in stim.y]
    value["nv"] = stim.nv
    value["la"] = sum((v & 0xFF) << (8 * n) for n, v in enumerate(stim.la))
    return hp.pack("rx_re_t", value)


def pack_channel(grp, layers):
    h = 0
    gdiag = 0
    step = hp.width("ant_vec_t")
    for l in range(layers):
        column = [{"re": grp.h[a][l][0], "im": grp.h[a][l][1]} for a in range(NUM_ANT)]
        h |= hp.pack("ant_vec_t", column) << (step * l)
        gdiag |= (grp.gram[l][l][0] & ((1 << G_W) - 1)) << (G_W * l)
    return h, gdiag


def rand_signed(rng, width):
    return rng.randint(-(1 << (width - 1)), (1 << (width - 1)) - 1)


def pack_bundle(rng, bundle, seq, layers, qm):
    """The model's bundle as the intake leaves it; layers at and above L carry junk the chain must ignore."""
    value = hp.zero("la_bundle_t")
    value.update(seq=seq & 0xFFFF, layers=layers, qm=qm)
    for l in range(MAX_LAYERS):
        if l < layers:
            value["z"][l] = {"re": bundle.rhs[l][0], "im": bundle.rhs[l][1]}
            value["prior"][l] = {"re": bundle.prior[l][0], "im": bundle.prior[l][1]}
            value["diag"][l] = bundle.loaded[l]
        else:
            value["z"][l] = {"re": rand_signed(rng, Z_W), "im": rand_signed(rng, Z_W)}
            value["prior"][l] = {"re": rand_signed(rng, PRIOR_W), "im": rand_signed(rng, PRIOR_W)}
            value["diag"][l] = rng.randrange(1 << DIAG_W)
    count = layers * qm
    value["cost"] = list(bundle.costs) + [0] * (MAX_BITS - count)
    value["prefer"] = sum(bit << b for b, bit in enumerate(bundle.prefer))
    return hp.pack("la_bundle_t", value)


def pack_gram(rng, gram, layers):
    """G of the record: the upper triangle in layer order, junk below the diagonal and past L."""
    step = hp.width("g_cplx_t")
    bits = 0
    for i in range(MAX_LAYERS):
        for j in range(MAX_LAYERS):
            if i < layers and j < layers and i <= j:
                re, im = gram[i][j]
            else:
                re, im = rand_signed(rng, G_W), rand_signed(rng, G_W)
            bits |= hp.pack("g_cplx_t", {"re": re, "im": im}) << (step * (i * MAX_LAYERS + j))
    return bits


def pack_order(rng, order):
    levels = list(order) + [rng.randrange(MAX_LAYERS) for _ in range(MAX_LAYERS - len(order))]
    return sum(layer << (2 * k) for k, layer in enumerate(levels))


# BENCH


@dataclass
class Expected:
    seq: int
    stim: Stimulus
    bundle: object
    cycle: int


class Bench:

    def __init__(self, dut):
        self.dut = dut
        self.pre_queue = deque()
        self.pre_checked = 0
        self.chain_queue = deque()
        self.chain_checked = 0
        self.errors = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.frame_pre_valid.value = 0
        self.dut.frame_chain_valid.value = 0
        self.dut.frame_chain_token.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self._pre_monitor())
        cocotb.start_soon(self._chain_monitor())

    @property
    def cycle(self):
        # Cycles since the first edge; a drive just after edge k and a sample in edge k's read-only phase both read k
        return int(get_sim_time("ps") // round(PERIOD_NS * 1000))

    async def drive_pre(self, stimuli, rng, gap_max=2):
        for seq, stim in enumerate(stimuli):
            grp = la.group_record(stim.H, stim.layers)
            bundle = la.intake(grp, stim.y, stim.nv, stim.model_bytes(), stim.frac_a, stim.qm)
            h, gdiag = pack_channel(grp, stim.layers)
            self.dut.frame_pre_valid.value = 1
            self.dut.frame_pre_re.value = pack_re(stim, seq)
            self.dut.frame_pre_sh.value = grp.sh
            self.dut.frame_pre_h.value = h
            self.dut.frame_pre_gdiag.value = gdiag
            self.pre_queue.append(Expected(seq & 0xFFFF, stim, bundle, self.cycle))
            await RisingEdge(self.dut.clk)
            self.dut.frame_pre_valid.value = 0
            await ClockCycles(self.dut.clk, 1 + rng.randint(0, gap_max))

    async def _pre_monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not self.dut.pre_frame_valid.value:
                continue
            if not self.pre_queue:
                self.errors.append(f"cycle {self.cycle}: bundle with no RE in flight")
                continue
            expected = self.pre_queue.popleft()
            seen = hp.unpack("la_bundle_t", self.dut.pre_frame_bundle.value.to_unsigned())
            self._check_bundle(expected, seen, self.cycle - expected.cycle)
            self.pre_checked += 1

    def _check_bundle(self, expected, seen, latency):
        stim = expected.stim
        name = f"RE {expected.seq} (L {stim.layers}, Qm {stim.qm}, ZAPR {int(stim.zapr)})"
        problems = []
        if latency != PRE_LATENCY:
            problems.append(f"latency {latency}, expected {PRE_LATENCY}")
        for field, value in (("seq", expected.seq), ("layers", stim.layers), ("qm", stim.qm)):
            if seen[field] != value:
                problems.append(f"{field} {seen[field]}, expected {value}")
        bundle = expected.bundle
        for l in range(stim.layers):
            for field, want in (("z", bundle.rhs[l]), ("prior", bundle.prior[l])):
                got = (seen[field][l]["re"], seen[field][l]["im"])
                if got != tuple(want):
                    problems.append(f"{field}[{l}] {got}, expected {tuple(want)}")
            if seen["diag"][l] != bundle.loaded[l]:
                problems.append(f"diag[{l}] {seen['diag'][l]}, expected {bundle.loaded[l]}")
        count = stim.layers * stim.qm
        want_cost = list(bundle.costs) + [0] * (MAX_BITS - count)
        want_prefer = list(bundle.prefer) + [0] * (MAX_BITS - count)
        got_prefer = [(seen["prefer"] >> b) & 1 for b in range(MAX_BITS)]
        if seen["cost"] != want_cost:
            problems.append(f"costs {seen['cost']}, expected {want_cost}")
        if got_prefer != want_prefer:
            problems.append(f"preferred bits {got_prefer}, expected {want_prefer}")
        if problems:
            self.errors.append(f"{name}: " + "; ".join(problems))

    async def finish_pre(self, total):
        for _ in range(PRE_LATENCY + 8):
            await RisingEdge(self.dut.clk)
        assert not self.errors, "\n".join(self.errors[:10])
        assert self.pre_checked == total, f"{self.pre_checked} bundles checked of {total}"
        assert not self.pre_queue, f"{len(self.pre_queue)} REs never left the intake"


    async def drive_chain(self, cases, rng, gap_max=2):
        """cases: (stimulus, order, token) each; the chain gets the model's bundle of the stimulus."""
        for seq, (stim, order, token) in enumerate(cases):
            grp = la.group_record(stim.H, stim.layers)
            bundle = la.intake(grp, stim.y, stim.nv, stim.model_bytes(), stim.frac_a, stim.qm)
            path = [(0, 0)] * MAX_LAYERS
            if not token:
                result = la.chain(bundle, grp.gram, order, stim.qm)
                for k in range(1, stim.layers):
                    path[k] = tuple(result.path[k])
            self.dut.frame_chain_valid.value = 1
            self.dut.frame_chain_token.value = int(token)
            self.dut.frame_chain_bundle.value = pack_bundle(rng, bundle, seq, stim.layers, stim.qm)
            self.dut.frame_chain_g.value = pack_gram(rng, grp.gram, stim.layers)
            self.dut.frame_chain_order.value = pack_order(rng, order)
            self.chain_queue.append(Expected(seq & 0xFFFF, stim, path, self.cycle))
            await RisingEdge(self.dut.clk)
            self.dut.frame_chain_valid.value = 0
            await ClockCycles(self.dut.clk, 1 + rng.randint(0, gap_max))

    async def _chain_monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not self.dut.chain_frame_valid.value:
                continue
            if not self.chain_queue:
                self.errors.append(f"cycle {self.cycle}: path with no RE in flight")
                continue
            expected = self.chain_queue.popleft()
            seen = hp.unpack("la_path_t", self.dut.chain_frame_path.value.to_unsigned())
            stim = expected.stim
            got = [(0, 0)] + [(seen["path"][k - 1]["i"], seen["path"][k - 1]["q"]) for k in range(1, MAX_LAYERS)]  # element 0 is level 1
            want = [(0, 0)] + expected.bundle[1:]
            problems = []
            latency = self.cycle - expected.cycle
            if latency != CHAIN_LATENCY:
                problems.append(f"latency {latency}, expected {CHAIN_LATENCY}")
            if seen["seq"] != expected.seq:
                problems.append(f"seq {seen['seq']}, expected {expected.seq}")
            if got != want:
                problems.append(f"path {got[1:]}, expected {want[1:]}")
            if problems:
                self.errors.append(f"RE {expected.seq} (L {stim.layers}, Qm {stim.qm}): " + "; ".join(problems))
            self.chain_checked += 1

    async def finish_chain(self, total):
        for _ in range(CHAIN_LATENCY + 8):
            await RisingEdge(self.dut.clk)
        assert not self.errors, "\n".join(self.errors[:10])
        assert self.chain_checked == total, f"{self.chain_checked} paths checked of {total}"
        assert not self.chain_queue, f"{len(self.chain_queue)} REs never left the chain"


def random_order(rng, layers):
    order = list(range(layers))
    rng.shuffle(order)
    return order


def generators(seed):
    return random.Random(seed), np.random.default_rng(seed)


# INTAKE TESTS


@cocotb.test()
async def pre_random(dut):
    """Bundles of random REs at every L and modulation, at full rate and with gaps, against the model."""
    rng, nrng = generators(11)
    stimuli = [make_stimulus(rng, nrng, rng.randint(2, MAX_LAYERS), rng.choice(QMS), zapr=rng.random() < 0.1)
               for _ in range(200)]
    bench = Bench(dut)
    await bench.start()
    await bench.drive_pre(stimuli, rng)
    await bench.finish_pre(len(stimuli))


@cocotb.test()
async def pre_every_layer_count_and_modulation(dut):
    """Every L from 2 to 4 with every modulation, back to back at one RE every 2 cycles."""
    rng, nrng = generators(12)
    stimuli = [make_stimulus(rng, nrng, layers, qm) for layers in range(2, MAX_LAYERS + 1) for qm in QMS
               for _ in range(4)]
    bench = Bench(dut)
    await bench.start()
    await bench.drive_pre(stimuli, rng, gap_max=0)
    await bench.finish_pre(len(stimuli))


@cocotb.test()
async def pre_zapr(dut):
    """ZAPR REs with junk bytes: zero means, constellation energy as variance, zero costs."""
    rng, nrng = generators(13)
    stimuli = [make_stimulus(rng, nrng, rng.randint(2, MAX_LAYERS), qm, bytes_kind="certain", zapr=True)
               for qm in QMS for _ in range(6)]
    bench = Bench(dut)
    await bench.start()
    await bench.drive_pre(stimuli, rng)
    await bench.finish_pre(len(stimuli))
    for stim in stimuli:
        bundle = la.intake(la.group_record(stim.H, stim.layers), stim.y, stim.nv, stim.model_bytes(),
                           stim.frac_a, stim.qm)
        assert all(mean == (0, 0) for mean in bundle.means), "a ZAPR RE has a nonzero mean in the model"


@cocotb.test()
async def pre_extremes(dut):
    """Full-scale z with sh = 15, near-certain and zero a priori, zero columns and an all-zero channel."""
    rng, nrng = generators(14)
    stimuli = []
    for qm in QMS:
        for layers in range(2, MAX_LAYERS + 1):
            stimuli.append(make_stimulus(rng, nrng, layers, qm, channel="unit", full_y=True))
            stimuli.append(make_stimulus(rng, nrng, layers, qm, channel="unit", bytes_kind="certain", full_y=True))
            stimuli.append(make_stimulus(rng, nrng, layers, qm, bytes_kind="certain"))
            stimuli.append(make_stimulus(rng, nrng, layers, qm, bytes_kind="zero"))
            stimuli.append(make_stimulus(rng, nrng, layers, qm, channel="zero_column", bytes_kind="mixed"))
            stimuli.append(make_stimulus(rng, nrng, layers, qm, channel="zero"))
    bench = Bench(dut)
    await bench.start()
    await bench.drive_pre(stimuli, rng)
    await bench.finish_pre(len(stimuli))
    peak = max(abs(part) for stim in stimuli[:2] for part in
               la.intake(la.group_record(stim.H, stim.layers), stim.y, stim.nv, stim.model_bytes(),
                         stim.frac_a, stim.qm).rhs[0])
    assert peak == 1 << 36, f"the full-scale case reached {peak}, not 2^36"


# CHAIN TESTS


@cocotb.test()
async def chain_random(dut):
    """Paths of random REs at every L, modulation and order against the model, with gaps."""
    rng, nrng = generators(21)
    cases = []
    for _ in range(200):
        layers = rng.randint(2, MAX_LAYERS)
        stim = make_stimulus(rng, nrng, layers, rng.choice(QMS), zapr=rng.random() < 0.1)
        cases.append((stim, random_order(rng, layers), False))
    bench = Bench(dut)
    await bench.start()
    await bench.drive_chain(cases, rng)
    await bench.finish_chain(len(cases))


@cocotb.test()
async def chain_every_layer_count_and_modulation(dut):
    """Every L from 2 to 4 with every modulation, ZAPR or not, back to back at one RE every 2 cycles."""
    rng, nrng = generators(22)
    cases = []
    for layers in range(2, MAX_LAYERS + 1):
        for qm in QMS:
            for zapr in (False, True):
                for _ in range(3):
                    cases.append((make_stimulus(rng, nrng, layers, qm, zapr=zapr), random_order(rng, layers), False))
    bench = Bench(dut)
    await bench.start()
    await bench.drive_chain(cases, rng, gap_max=0)
    await bench.finish_chain(len(cases))


@cocotb.test()
async def chain_extremes(dut):
    """Full-scale z with sh = 15, near-certain and zero a priori, zero pivots from zero and equal columns."""
    rng, nrng = generators(23)
    cases = []
    for qm in QMS:
        for layers in range(2, MAX_LAYERS + 1):
            for kind in ("unit", "unit_certain", "certain", "zero_bytes", "zero_column", "zero"):
                channel = {"unit_certain": "unit", "certain": "random", "zero_bytes": "random"}.get(kind, kind)
                bytes_kind = {"unit_certain": "certain", "certain": "certain", "zero_bytes": "zero"}.get(kind, "mixed")
                stim = make_stimulus(rng, nrng, layers, qm, channel=channel, bytes_kind=bytes_kind,
                                     full_y=channel == "unit")
                cases.append((stim, random_order(rng, layers), False))
    bench = Bench(dut)
    await bench.start()
    await bench.drive_chain(cases, rng)
    await bench.finish_chain(len(cases))
    floored = 0
    for stim, order, _ in cases:
        grp = la.group_record(stim.H, stim.layers)
        bundle = la.intake(grp, stim.y, stim.nv, stim.model_bytes(), stim.frac_a, stim.qm)
        floored += sum(pivot == la.PIVOT_MIN for pivot in la.chain(bundle, grp.gram, order, stim.qm).pivots)
    assert floored > 0, "no case took a pivot at its floor"


@cocotb.test()
async def chain_tokens(dut):
    """Tokens between searched REs leave zero paths in order and change nothing for the others."""
    rng, nrng = generators(24)
    cases = []
    for _ in range(60):
        layers = rng.randint(2, MAX_LAYERS)
        stim = make_stimulus(rng, nrng, layers, rng.choice(QMS))
        cases.append((stim, random_order(rng, layers), rng.random() < 0.3))
    bench = Bench(dut)
    await bench.start()
    await bench.drive_chain(cases, rng, gap_max=1)
    await bench.finish_chain(len(cases))
