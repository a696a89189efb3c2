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
        # Every part at one LSB takes sh to 15, and column 0 at -1 meets y at -2^15 for z 2^sh = 2^48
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
        self.errors = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.frame_pre_valid.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self._pre_monitor())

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
    assert peak == 1 << 48, f"the full-scale case reached {peak}, not 2^48"
