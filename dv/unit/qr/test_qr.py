import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import hsd_model as model
import hsd_pack as hp

PERIOD_NS = 2.604
MAX_LAYERS = hp.param("MAX_LAYERS")
NUM_ANT = hp.param("NUM_ANT")
GRP_ENTRIES = hp.param("RSTORE_ENTRIES")
SPACING = 16
LATENCY_TARGET = 64
IN_MIN = -(1 << 15)
IN_MAX = (1 << 15) - 1


# STIMULUS


def clip16(value):
    return max(IN_MIN, min(IN_MAX, int(round(value))))


def column(rng, amp):
    return [(rng.randint(-amp, amp), rng.randint(-amp, amp)) for _ in range(NUM_ANT)]


def channel(rng, kind, layers):
    """Channel as H[a][l] for all four columns; columns from `layers` on are junk."""
    if kind == "random":
        amp = (1 << rng.randint(0, 15)) - 1 if rng.random() < 0.7 else IN_MAX
        cols = [column(rng, max(amp, 1)) for _ in range(layers)]
    elif kind == "full":
        cols = [[(rng.choice([IN_MIN, IN_MAX, rng.randint(IN_MIN, IN_MAX)]),
                  rng.choice([IN_MIN, IN_MAX, rng.randint(IN_MIN, IN_MAX)]))
                 for _ in range(NUM_ANT)] for _ in range(layers)]
    elif kind == "collinear":
        # Columns close to a multiple of the first one
        amp = (1 << rng.randint(4, 14))
        base = column(rng, amp)
        cols = [base]
        for _ in range(1, layers):
            alpha = complex(rng.uniform(-1.5, 1.5), rng.uniform(-1.5, 1.5))
            noise = rng.choice([0, 1, 2, 4, 16])
            cols.append([
                (clip16((alpha * complex(*base[a])).real + rng.randint(-noise, noise)),
                 clip16((alpha * complex(*base[a])).imag + rng.randint(-noise, noise)))
                for a in range(NUM_ANT)])
        rng.shuffle(cols)
    elif kind == "deficient":
        amp = (1 << rng.randint(2, 15)) - 1
        cols = [column(rng, amp) for _ in range(layers)]
        if layers > 1:
            src, dst = rng.sample(range(layers), 2)
            pick = rng.random()
            if pick < 0.4:
                cols[dst] = list(cols[src])
            elif pick < 0.7:
                cols[dst] = [(0, 0)] * NUM_ANT
            else:
                cols[dst] = [(clip16(2 * re), clip16(2 * im)) for re, im in cols[src]]
        else:
            cols[0] = [(0, 0)] * NUM_ANT if rng.random() < 0.5 else cols[0]
        if rng.random() < 0.1:
            cols = [[(0, 0)] * NUM_ANT for _ in range(layers)]
    elif kind == "exact":
        # Power-of-two columns along the antenna axes make every square root and
        # reciprocal exact, the boundary of their correction steps
        cols = []
        for l in range(layers):
            col = [(0, 0)] * NUM_ANT
            amp = 1 << rng.randint(0, 14)
            col[(l + rng.randint(0, 1)) % NUM_ANT] = rng.choice([(amp, 0), (0, amp), (-amp, 0), (0, -amp)])
            cols.append(col)
    elif kind == "tiny":
        amp = rng.choice([1, 1, 2, 3, 7])
        cols = [column(rng, amp) for _ in range(layers)]
    else:
        raise ValueError(kind)
    junk = [column(rng, IN_MAX) for _ in range(MAX_LAYERS - layers)]
    cols = cols + junk
    return [[cols[l][a] for l in range(MAX_LAYERS)] for a in range(NUM_ANT)]


KINDS = ("random", "full", "collinear", "deficient", "tiny", "exact")


@dataclass
class Case:
    grp: int
    layers: int
    mode: int
    H: list
    value: int = 0
    expected: dict = None
    accepted: int = -1


def make_case(rng, grp, kind=None, layers=None, mode=None):
    kind = kind or rng.choice(KINDS)
    layers = layers or rng.randint(1, MAX_LAYERS)
    mode = rng.randint(0, 1) if mode is None else mode
    H = channel(rng, kind, layers)
    group = {
        "grp": grp,
        "layers": layers,
        "order_mode": mode,
        "h": [[{"re": H[a][l][0], "im": H[a][l][1]} for a in range(NUM_ANT)] for l in range(MAX_LAYERS)],
    }
    case = Case(grp, layers, mode, H, hp.pack("qr_in_t", group))
    case.expected = expected_out(case)
    return case


def expected_out(case):
    """QR output record from the reference model; levels and columns past L are zero."""
    H = [[case.H[a][l] for l in range(case.layers)] for a in range(NUM_ANT)]
    qr = model.qr_group(H, case.layers, case.mode)
    value = hp.zero("qr_out_t")
    rent = value["rent"]
    rent["grp"] = case.grp
    rent["layers"] = case.layers
    rent["sh"] = qr.sh
    rent["order"] = list(qr.order) + [0] * (MAX_LAYERS - case.layers)
    rent["zdiag"] = sum(1 << k for k, flag in enumerate(qr.zdiag) if flag)
    for k in range(case.layers):
        for j in range(case.layers):
            re, im = qr.R[k][j]
            rent["r"][k][j] = {"re": re, "im": im}
        for a in range(NUM_ANT):
            re, im = qr.W[k][a]
            value["w"][k][a] = {"re": re, "im": im}
    return value


def describe_mismatch(case, got):
    exp = case.expected
    lines = [f"group {case.grp} layers {case.layers} mode {case.mode} H {case.H}"]
    for name in ("grp", "layers", "sh", "order", "zdiag"):
        if got["rent"][name] != exp["rent"][name]:
            lines.append(f"  {name}: expected {exp['rent'][name]} got {got['rent'][name]}")
    for k in range(MAX_LAYERS):
        for j in range(MAX_LAYERS):
            if got["rent"]["r"][k][j] != exp["rent"]["r"][k][j]:
                lines.append(f"  R[{k}][{j}]: expected {exp['rent']['r'][k][j]} got {got['rent']['r'][k][j]}")
        for a in range(NUM_ANT):
            if got["w"][k][a] != exp["w"][k][a]:
                lines.append(f"  W[{k}][{a}]: expected {exp['w'][k][a]} got {got['w'][k][a]}")
    return "\n".join(lines)


# HARNESS


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.todo = deque()
        self.sent = deque()
        self.rstore_seen = []
        self.rotate_seen = []
        self.accept_cycles = []
        self.latencies = []
        self.in_gap = 0.0
        self.rstore_ready_p = 1.0
        self.rotate_ready_p = 1.0
        self.drop = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        dut.ingest_qr_valid.value = 0
        dut.ingest_qr_group.value = 0
        dut.rstore_qr_ready.value = 0
        dut.rotate_qr_ready.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.drive())
        cocotb.start_soon(self.watch())

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def drive(self):
        dut = self.dut
        current = None
        while True:
            await FallingEdge(dut.clk)
            if self.drop:
                current = None
                self.drop = False
            if current is None and self.todo and self.rng.random() >= self.in_gap:
                current = self.todo.popleft()
                dut.ingest_qr_group.value = current.value
                dut.ingest_qr_valid.value = 1
            elif current is None:
                dut.ingest_qr_valid.value = 0
            await ReadOnly()
            if current is not None and int(dut.qr_ingest_ready.value):
                current.accepted = self.cycle
                self.accept_cycles.append(self.cycle)
                self.sent.append(current)
                current = None

    async def watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.rstore_qr_ready.value = int(self.rng.random() < self.rstore_ready_p)
            dut.rotate_qr_ready.value = int(self.rng.random() < self.rotate_ready_p)
            await ReadOnly()
            rs_valid = int(dut.qr_rstore_valid.value)
            ro_valid = int(dut.qr_rotate_valid.value)
            completed = min(len(self.rstore_seen), len(self.rotate_seen))
            if (rs_valid or ro_valid) and len(self.latencies) == completed and completed < len(self.sent):
                self.latencies.append(self.cycle - self.sent[completed].accepted)
            if rs_valid and int(dut.rstore_qr_ready.value):
                self.rstore_seen.append(hp.unpack("rentry_t", dut.qr_rstore_entry.value))
            if ro_valid and int(dut.rotate_qr_ready.value):
                self.rotate_seen.append(hp.unpack("qr_out_t", dut.qr_rotate_group.value))

    async def run(self, cases, limit=None):
        for case in cases:
            self.todo.append(case)
        total = len(self.sent) + len(self.todo)
        limit = limit or (len(cases) * SPACING * 8 + 400)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if len(self.rstore_seen) >= total and len(self.rotate_seen) >= total:
                break
        assert len(self.rstore_seen) == total, f"{len(self.rstore_seen)} R store entries for {total} groups"
        assert len(self.rotate_seen) == total, f"{len(self.rotate_seen)} rotation records for {total} groups"

    def check(self):
        sent = list(self.sent)
        assert len(sent) == len(self.rstore_seen) == len(self.rotate_seen)
        bad = 0
        for case, rent, out in zip(sent, self.rstore_seen, self.rotate_seen):
            assert rent == out["rent"], f"group {case.grp}: the two outputs differ"
            if out != case.expected:
                bad += 1
                if bad <= 5:
                    self.dut._log.error(describe_mismatch(case, out))
        assert bad == 0, f"{bad} of {len(sent)} groups differ from the model"
        return self.stats(sent)

    def stats(self, sent):
        """Counts of the corner cases that the compared groups reached."""
        limit = (1 << 19) - 1
        counts = {"zdiag": 0, "saturated": 0, "reordered": 0, "layers": set()}
        for case in sent:
            rent, w = case.expected["rent"], case.expected["w"]
            counts["layers"].add(case.layers)
            counts["zdiag"] += rent["zdiag"] != 0
            counts["reordered"] += rent["order"][:case.layers] != list(range(case.layers))
            parts = [v for row in rent["r"] for e in row for v in (e["re"], e["im"])]
            parts += [v for row in w for e in row for v in (e["re"], e["im"])]
            counts["saturated"] += any(v in (limit, -limit - 1) for v in parts)
        self.dut._log.info(f"corner cases reached: {counts}")
        return counts


def seed_of(name):
    return sum(ord(ch) for ch in name) * 7919 + cocotb.RANDOM_SEED


# TESTS


@cocotb.test()
async def test_directed(dut):
    """Each stimulus kind at each layer count and ordering mode."""
    bench = Bench(dut, seed_of("directed"))
    await bench.start()
    cases = []
    grp = 0
    for kind in KINDS:
        for layers in range(1, MAX_LAYERS + 1):
            for mode in (0, 1):
                for _ in range(3):
                    cases.append(make_case(bench.rng, grp % GRP_ENTRIES, kind, layers, mode))
                    grp += 1
    await bench.run(cases)
    counts = bench.check()
    assert counts["zdiag"] and counts["reordered"], counts


@cocotb.test()
async def test_random(dut):
    """Mixed random groups offered back to back with both outputs ready."""
    bench = Bench(dut, seed_of("random"))
    await bench.start()
    cases = [make_case(bench.rng, i % GRP_ENTRIES) for i in range(400)]
    await bench.run(cases)
    bench.check()


@cocotb.test()
async def test_rate(dut):
    """Four-layer groups back to back: one accepted every 16 cycles, latency measured."""
    bench = Bench(dut, seed_of("rate"))
    await bench.start()
    cases = [make_case(bench.rng, i % GRP_ENTRIES, "random", MAX_LAYERS) for i in range(40)]
    await bench.run(cases)
    bench.check()
    gaps = [b - a for a, b in zip(bench.accept_cycles, bench.accept_cycles[1:])]
    assert max(gaps) <= SPACING, f"accept gaps {sorted(set(gaps))}"
    latency = max(bench.latencies)
    dut._log.info(f"accept gap {max(gaps)} cycles, latency {min(bench.latencies)} to {latency} cycles")
    assert latency <= LATENCY_TARGET, f"latency {latency} cycles exceeds {LATENCY_TARGET}"


@cocotb.test()
async def test_backpressure(dut):
    """Random gaps at the input and random, independent ready on both outputs."""
    bench = Bench(dut, seed_of("backpressure"))
    bench.in_gap = 0.3
    bench.rstore_ready_p = 0.35
    bench.rotate_ready_p = 0.6
    await bench.start()
    cases = [make_case(bench.rng, i % GRP_ENTRIES) for i in range(150)]
    await bench.run(cases, limit=150 * 200)
    bench.check()


@cocotb.test()
async def test_stall_one_side(dut):
    """One output held off for long stretches while the other is always ready."""
    bench = Bench(dut, seed_of("stall"))
    await bench.start()
    bench.rstore_ready_p = 0.02
    cases = [make_case(bench.rng, i % GRP_ENTRIES) for i in range(20)]
    await bench.run(cases, limit=20 * 1000)
    bench.check()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with groups in flight, then a group offered in the first cycle after reset."""
    bench = Bench(dut, seed_of("reset"))
    await bench.start()
    for case in [make_case(bench.rng, i) for i in range(6)]:
        bench.todo.append(case)
    await ClockCycles(dut.clk, 50)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.todo.clear()
    bench.drop = True
    await ReadOnly()
    assert int(dut.qr_ingest_ready.value) == 0
    assert int(dut.qr_rstore_valid.value) == 0 and int(dut.qr_rotate_valid.value) == 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    # Nothing from before the reset may appear: start the bookkeeping afresh.
    bench.sent.clear()
    bench.rstore_seen.clear()
    bench.rotate_seen.clear()
    bench.latencies.clear()
    dut.rst_n.value = 1
    cases = [make_case(bench.rng, i, "random", MAX_LAYERS, i % 2) for i in range(4)]
    await bench.run(cases)
    bench.check()
