import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import hsd_model as model
import hsd_order
import hsd_pack as hp

PERIOD_NS = 2.604
MAX_LAYERS = hp.param("MAX_LAYERS")
NUM_ANT = hp.param("NUM_ANT")
GRP_ENTRIES = hp.param("RSTORE_ENTRIES")
SPACING = 16
PILOT_TO_ACCEPT = 1  # ingest offers the group in the cycle after its pilot beat
LATENCY_FIXED_ORDER = 64  # from the pilot beat, natural and sorted order
LATENCY_MIN_RESIDUAL = 97
LATENCY_CEILING = 97  # any group, any mode, from the pilot beat
LEAVE_SPACING = 2  # least cycles between groups leaving QR
IN_MIN = -(1 << 15)
IN_MAX = (1 << 15) - 1
QMS = (2, 4, 6, 8)
MODES = (model.ORDER_NATURAL, model.ORDER_SORTED, model.ORDER_MIN_RESIDUAL)
HADAMARD = ((1, 1, 1, 1), (1, -1, 1, -1), (1, 1, -1, -1), (1, -1, -1, 1))
UNITS = ((1, 0), (0, 1), (-1, 0), (0, -1))
SATURATED_SEED = 1407  # tiny channels and full pilots that saturate every score term at 2 to 4 layers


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
    elif kind == "hadamard":
        # Orthogonal columns of power-of-two norm, also across antennas
        top = rng.randint(6, 14)
        ant_units = [rng.choice(UNITS) for _ in range(NUM_ANT)]
        cols = []
        for index in rng.sample(range(NUM_ANT), layers):
            unit = model.cmul(rng.choice(UNITS), (1 << (top - rng.randint(0, 5)), 0))
            cols.append([model.cmul(model.cmul(unit, ant_units[a]), (HADAMARD[a][index], 0)) for a in range(NUM_ANT)])
    elif kind == "spread":
        # One column a multiple of another plus a few LSBs, so the flagged level depends on the order
        size = rng.randint(8, 13)
        cols = [column(rng, (1 << size) - 1) for _ in range(layers)]
        src, dst = rng.sample(range(layers), 2)
        gain = rng.choice([1 / 3, 0.5, 2.0, 3.0]) * rng.choice([1, -1, 1j, -1j])
        noise = max(1, int((1 << (size - 5)) * rng.uniform(0.3, 1.5)))
        cols[dst] = [(clip16((gain * complex(*cols[src][a])).real + rng.randint(-noise, noise)),
                      clip16((gain * complex(*cols[src][a])).imag + rng.randint(-noise, noise)))
                     for a in range(NUM_ANT)]
    elif kind == "orthogonal":
        # Equal columns on separate antennas, so every order ties at a zero pilot
        amp = 1 << rng.randint(10, 14)
        part = rng.choice([(amp, 0), (0, amp), (-amp, 0), (0, -amp)])
        antennas = rng.sample(range(NUM_ANT), layers)
        cols = [[part if a == antennas[l] else (0, 0) for a in range(NUM_ANT)] for l in range(layers)]
    else:
        raise ValueError(kind)
    junk = [column(rng, IN_MAX) for _ in range(MAX_LAYERS - layers)]
    cols = cols + junk
    return [[cols[l][a] for l in range(MAX_LAYERS)] for a in range(NUM_ANT)]


KINDS = ("random", "full", "collinear", "deficient", "tiny", "exact")
PILOTS = ("received", "random", "full", "zero")


def pilot_vector(rng, kind, H, layers, qm):
    """First received vector of the group, as (re, im) by antenna."""
    if kind == "zero":
        return [(0, 0)] * NUM_ANT
    if kind == "full":
        return [(rng.choice([IN_MIN, IN_MAX]), rng.choice([IN_MIN, IN_MAX])) for _ in range(NUM_ANT)]
    if kind == "random":
        amp = (1 << rng.randint(0, 15)) - 1
        return [(rng.randint(-amp, amp), rng.randint(-amp, amp)) for _ in range(NUM_ANT)]
    if kind == "received":
        table = model.AMP_TABLE[qm]
        symbols = [complex(rng.choice(table), rng.choice(table)) for _ in range(layers)]
        noise = rng.choice([0, 1, 16, 256, 4096])
        pilot = []
        for a in range(NUM_ANT):
            value = sum(complex(*H[a][l]) * symbols[l] for l in range(layers))
            pilot.append((clip16(value.real + rng.gauss(0, noise)), clip16(value.imag + rng.gauss(0, noise))))
        return pilot
    raise ValueError(kind)


@dataclass
class Case:
    grp: int
    layers: int
    mode: int
    H: list
    qm: int = 2
    pilot: list = None
    value: int = 0
    expected: dict = None
    accepted: int = -1
    scores: list = None  # every order with its score, minimum-residual mode only


def columns_of(case):
    return [[case.H[a][l] for l in range(case.layers)] for a in range(NUM_ANT)]


def make_case(rng, grp, kind=None, layers=None, mode=None, qm=None, pilot=None, H=None, soft=0):
    kind = kind or rng.choice(KINDS)
    layers = layers or rng.randint(1, MAX_LAYERS)
    mode = rng.randint(0, 1) if mode is None else mode
    qm = qm or rng.choice(QMS)
    H = H or channel(rng, kind, layers)
    if pilot is None or isinstance(pilot, str):
        pilot = pilot_vector(rng, pilot or rng.choice(PILOTS), H, layers, qm)
    group = {
        "grp": grp,
        "layers": layers,
        "qm": qm,
        "order_mode": mode,
        "h": [[{"re": H[a][l][0], "im": H[a][l][1]} for a in range(NUM_ANT)] for l in range(MAX_LAYERS)],
        "pilot": [{"re": re, "im": im} for re, im in pilot],
        "soft_en": soft,
    }
    case = Case(grp, layers, mode, H, qm, pilot, hp.pack("qr_in_t", group))
    if mode == model.ORDER_MIN_RESIDUAL:
        case.scores = hsd_order.order_scores(columns_of(case), layers, qm, pilot)
    case.expected = expected_out(case)
    return case


def expected_out(case):
    """QR output record from the reference model; levels and columns past L are zero."""
    qr = model.qr_group(columns_of(case), case.layers, case.mode, qm=case.qm, pilot=case.pilot)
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
    lines = [f"group {case.grp} layers {case.layers} mode {case.mode} qm {case.qm} H {case.H} pilot {case.pilot}"]
    for name in ("grp", "layers", "sh", "order", "zdiag"):
        if got["rent"][name] != exp["rent"][name]:
            lines.append(f"  {name}: expected {exp['rent'][name]} got {got['rent'][name]}")
    if case.scores is not None:
        table = dict(case.scores)
        seen = tuple(got["rent"]["order"][:case.layers])
        wanted = tuple(exp["rent"]["order"][:case.layers])
        lines.append(f"  model scores: order {wanted} {table[wanted]}, order {seen} {table.get(seen, 'not an order')}")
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
        self.rstore_cycles = []
        self.rotate_cycles = []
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
            if int(dut.qr_rstore_valid.value) and int(dut.rstore_qr_ready.value):
                self.rstore_seen.append(hp.unpack("rentry_t", dut.qr_rstore_entry.value))
                self.rstore_cycles.append(self.cycle)
            if int(dut.qr_rotate_valid.value) and int(dut.rotate_qr_ready.value):
                self.rotate_seen.append(hp.unpack("qr_out_t", dut.qr_rotate_group.value))
                self.rotate_cycles.append(self.cycle)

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
        counts = self.stats(sent)
        if self.rstore_ready_p == 1.0 and self.rotate_ready_p == 1.0:
            self.check_timing()
        return counts

    def check_timing(self):
        """Each output leaves at the later of its pilot plus its mode's latency and two cycles after the group ahead."""
        sent = list(self.sent)
        assert len(self.rstore_cycles) == len(self.rotate_cycles) == len(sent)
        late = []
        from_pilot = {mode: [] for mode in MODES}
        held = 0
        early = []
        gaps = []
        for output, cycles in (("R store", self.rstore_cycles), ("rotation", self.rotate_cycles)):
            for number, (case, leave) in enumerate(zip(sent, cycles)):
                pilot = case.accepted - PILOT_TO_ACCEPT
                latency = LATENCY_MIN_RESIDUAL if case.mode == model.ORDER_MIN_RESIDUAL else LATENCY_FIXED_ORDER
                due = pilot + latency
                if number:
                    gaps.append(leave - cycles[number - 1])
                    if cycles[number - 1] + LEAVE_SPACING > due:
                        due = cycles[number - 1] + LEAVE_SPACING
                        held += 1
                from_pilot[case.mode].append(leave - pilot)
                after = f"after mode {sent[number - 1].mode}" if number else "first"
                if leave < due:
                    early.append(f"group {number} mode {case.mode} {after}, {output}: left {leave - pilot} cycles "
                                 f"from its pilot, rule gives {due - pilot}")
                if leave > due:
                    late.append(f"group {number} mode {case.mode} {after}, {output}: left {leave - pilot} cycles "
                                f"from its pilot, rule allows {due - pilot}")
                if leave - pilot > LATENCY_CEILING:
                    late.append(f"group {number} mode {case.mode} {after}, {output}: left {leave - pilot} cycles "
                                f"from its pilot, past the {LATENCY_CEILING}-cycle ceiling")
        for mode, values in from_pilot.items():
            if values:
                self.dut._log.info(f"mode {mode}: {min(values)} to {max(values)} cycles from the pilot "
                                   f"over {len(values) // 2} groups")
        self.dut._log.info(f"outputs held by the group ahead {held}, ahead of the rule {len(early)}, "
                           f"leave gaps {sorted(set(gaps))}")
        assert not late, f"{len(late)} late: " + " | ".join(late)
        assert not early, f"{len(early)} early: " + " | ".join(early)

    def stats(self, sent):
        """Counts of the corner cases that the groups reach."""
        limit = (1 << 19) - 1
        counts = {"zdiag": 0, "saturated": 0, "reordered": 0, "layers": set(), "qm": set(),
                  "mr": 0, "mr_tie": 0, "mr_some_zdiag": 0, "mr_reordered": 0}
        for case in sent:
            rent, w = case.expected["rent"], case.expected["w"]
            counts["layers"].add(case.layers)
            counts["qm"].add(case.qm)
            if case.scores is not None:
                best = min(score for _, score in case.scores)
                flagged = [any(model.qr_group(columns_of(case), case.layers, 0, fixed_order=list(levels)).zdiag)
                           for levels, _ in case.scores]
                counts["mr"] += 1
                counts["mr_tie"] += sum(score == best for _, score in case.scores) > 1
                counts["mr_some_zdiag"] += any(flagged) and not all(flagged)
                counts["mr_reordered"] += rent["order"][:case.layers] != list(range(case.layers))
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


async def run_rate(dut, name, modes):
    """Four-layer groups back to back: one accepted every 16 cycles, latency measured."""
    bench = Bench(dut, seed_of(name))
    await bench.start()
    cases = [make_case(bench.rng, i % GRP_ENTRIES, "random", MAX_LAYERS, modes[i % len(modes)])
             for i in range(40)]
    await bench.run(cases)
    gaps = [b - a for a, b in zip(bench.accept_cycles, bench.accept_cycles[1:])]
    dut._log.info(f"accept gaps {sorted(set(gaps))} cycles")
    bench.check()
    assert max(gaps) <= SPACING, f"accept gaps {sorted(set(gaps))}"


@cocotb.test()
async def test_rate(dut):
    """Natural and sorted groups at the sustained rate."""
    await run_rate(dut, "rate", (model.ORDER_NATURAL, model.ORDER_SORTED))


@cocotb.test()
async def test_rate_min_residual(dut):
    """Minimum-residual groups at the sustained rate."""
    await run_rate(dut, "rate_mr", (model.ORDER_MIN_RESIDUAL,))


@cocotb.test()
async def test_rate_all_modes(dut):
    """The three ordering modes interleaved at the sustained rate."""
    await run_rate(dut, "rate_modes", MODES)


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
    bench.rstore_cycles.clear()
    bench.rotate_cycles.clear()
    dut.rst_n.value = 1
    cases = [make_case(bench.rng, i, "random", MAX_LAYERS, i % 2) for i in range(4)]
    await bench.run(cases)
    bench.check()


# MINIMUM-RESIDUAL ORDER


@cocotb.test()
async def test_mr_directed(dut):
    """Every stimulus kind at each layer count and QAM order with a received pilot."""
    bench = Bench(dut, seed_of("mr_directed"))
    await bench.start()
    cases = []
    grp = 0
    for kind in KINDS:
        for layers in range(1, MAX_LAYERS + 1):
            for qm in QMS:
                cases.append(make_case(bench.rng, grp % GRP_ENTRIES, kind, layers, model.ORDER_MIN_RESIDUAL, qm,
                                       "received"))
                grp += 1
    counts = bench.stats(cases)
    assert counts["mr_reordered"] and counts["qm"] == set(QMS), counts
    await bench.run(cases)
    bench.check()


@cocotb.test()
async def test_mr_random(dut):
    """Random channels and pilots at one to four layers and every QAM order."""
    bench = Bench(dut, seed_of("mr_random"))
    await bench.start()
    cases = [make_case(bench.rng, i % GRP_ENTRIES, mode=model.ORDER_MIN_RESIDUAL) for i in range(200)]
    counts = bench.stats(cases)
    assert counts["layers"] == set(range(1, MAX_LAYERS + 1)) and counts["qm"] == set(QMS), counts
    await bench.run(cases)
    bench.check()


@cocotb.test()
async def test_mr_ties(dut):
    """Orders whose scores tie at the minimum, which go to the lowest order index."""
    bench = Bench(dut, seed_of("mr_ties"))
    await bench.start()
    rng = bench.rng
    saturating = random.Random(SATURATED_SEED)
    cases = []
    saturated = []
    grp = 0
    for layers in range(2, MAX_LAYERS + 1):
        for qm in QMS:
            # Swapping two equal columns keeps every score
            H = channel(rng, "random", layers)
            src, dst = rng.sample(range(layers), 2)
            for a in range(NUM_ANT):
                H[a][dst] = H[a][src]
            cases.append(make_case(rng, grp % GRP_ENTRIES, None, layers, model.ORDER_MIN_RESIDUAL, qm, "received", H))
            grp += 1
            # Equal orthogonal columns and a zero pilot tie every order
            cases.append(make_case(rng, grp % GRP_ENTRIES, "orthogonal", layers, model.ORDER_MIN_RESIDUAL, qm,
                                   "zero"))
            grp += 1
            # A weak channel against a full-scale pilot saturates the scores
            H = channel(saturating, "tiny", layers)
            pilot = pilot_vector(saturating, "full", H, layers, qm)
            saturated.append(make_case(rng, grp % GRP_ENTRIES, "tiny", layers, model.ORDER_MIN_RESIDUAL, qm, pilot, H))
            cases.append(saturated[-1])
            grp += 1
    # Orders (1, 2, 0) and (2, 1, 0) tie at the minimum
    H = [[(1 << 14, 0) if a == l else (0, 0) for l in range(MAX_LAYERS)] for a in range(NUM_ANT)]
    pilot = [(16384, 16384), (0, 0), (0, 0), (0, 0)]
    cases.append(make_case(rng, grp % GRP_ENTRIES, None, 3, model.ORDER_MIN_RESIDUAL, 2, pilot, H))
    assert cases[-1].expected["rent"]["order"][:3] == [1, 2, 0]
    counts = bench.stats(cases)
    assert counts["mr_tie"] >= len(cases) * 2 // 3, counts
    assert all(len({score for _, score in case.scores}) == 1 for case in saturated)
    await bench.run(cases)
    bench.check()


@cocotb.test()
async def test_mr_zero_diagonal(dut):
    """Rank-deficient channels whose zero diagonals appear in some orders."""
    bench = Bench(dut, seed_of("mr_zero_diagonal"))
    await bench.start()
    cases = []
    grp = 0
    for kind in ("deficient", "collinear", "spread"):
        for layers in range(2, MAX_LAYERS + 1):
            for qm in QMS:
                for _ in range(2):
                    cases.append(make_case(bench.rng, grp % GRP_ENTRIES, kind, layers, model.ORDER_MIN_RESIDUAL, qm))
                    grp += 1
    counts = bench.stats(cases)
    assert counts["zdiag"] and counts["mr_some_zdiag"], counts
    await bench.run(cases)
    bench.check()


@cocotb.test()
async def test_mr_power_of_two(dut):
    """Power-of-two channels, where square roots, reciprocals and W are exact."""
    bench = Bench(dut, seed_of("mr_power_of_two"))
    await bench.start()
    cases = []
    grp = 0
    for kind in ("exact", "hadamard"):
        for layers in range(1, MAX_LAYERS + 1):
            for qm in QMS:
                for pilot in ("received", "random"):
                    cases.append(make_case(bench.rng, grp % GRP_ENTRIES, kind, layers, model.ORDER_MIN_RESIDUAL, qm,
                                           pilot))
                    grp += 1
    await bench.run(cases)
    bench.check()


@cocotb.test()
async def test_mr_zero_pilot(dut):
    """A group whose pilot is zero, as when its first RE never arrived."""
    bench = Bench(dut, seed_of("mr_zero_pilot"))
    await bench.start()
    cases = []
    grp = 0
    for kind in KINDS:
        for layers in range(1, MAX_LAYERS + 1):
            cases.append(make_case(bench.rng, grp % GRP_ENTRIES, kind, layers, model.ORDER_MIN_RESIDUAL, None,
                                   "zero"))
            grp += 1
    counts = bench.stats(cases)
    assert counts["mr_reordered"], counts
    await bench.run(cases)
    bench.check()


@cocotb.test()
async def test_mr_backpressure(dut):
    """All three modes mixed, with random input gaps and independent ready on both outputs."""
    bench = Bench(dut, seed_of("mr_backpressure"))
    bench.in_gap = 0.3
    bench.rstore_ready_p = 0.4
    bench.rotate_ready_p = 0.6
    await bench.start()
    cases = [make_case(bench.rng, i % GRP_ENTRIES, mode=i % 3) for i in range(120)]
    await bench.run(cases, limit=120 * 200)
    bench.check()


# LOOK-AHEAD RECORDS


LA_RECORDS = hp.param("LA_RECORDS")
PILOT_TO_CHANNEL = 8  # channel write, cycles from the pilot beat without output stalls
PILOT_TO_ORDER = {model.ORDER_NATURAL: 2, model.ORDER_SORTED: 36, model.ORDER_MIN_RESIDUAL: 85}
ORDER_WAIT_MAX = 2  # a natural or sorted order write can wait behind the others


def record_of(case):
    """Channel part and order of a soft group's record from the model's QR."""
    qr = model.qr_group(columns_of(case), case.layers, case.mode, qm=case.qm, pilot=case.pilot)
    grp = hp.zero("la_grp_t")
    grp["sh"] = qr.sh
    for l in range(case.layers):
        for a in range(NUM_ANT):
            grp["h"][l][a] = {"re": case.H[a][l][0], "im": case.H[a][l][1]}
    hn = [[(case.H[a][l][0] << qr.sh, case.H[a][l][1] << qr.sh) for l in range(case.layers)]
          for a in range(NUM_ANT)]
    for i in range(case.layers):
        for j in range(i, case.layers):
            re = sum(model.cmul_conj(hn[a][i], hn[a][j])[0] for a in range(NUM_ANT))
            im = sum(model.cmul_conj(hn[a][i], hn[a][j])[1] for a in range(NUM_ANT))
            grp["g"][i][j] = {"re": re, "im": im}
    order = list(qr.order) + [0] * (MAX_LAYERS - case.layers)
    return grp, order


class RecordBench(Bench):
    """Bench that also drives la_qr_free as the look-ahead unit would and watches the record writes."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.held = 0  # records taken and not yet freed
        self.hold_free = False  # la_qr_free forced low
        self.free_delay = (0, 0)  # cycles from a record's order write to its free
        self.frees = []  # cycles at which a record is freed
        self.takes = []  # (cycle, accepted case)
        self.grp_writes = []  # (cycle, la_grp_t)
        self.ord_writes = []  # (cycle, la_ord_t)
        self.free_low_cycles = 0
        self.waited = 0  # cycles a soft group was offered with la_qr_free low

    async def start(self):
        self.dut.la_qr_free.value = 1
        await super().start()
        cocotb.start_soon(self.records())

    async def records(self):
        dut = self.dut
        taken_before = 0
        written = {}
        while True:
            await FallingEdge(dut.clk)
            self.held -= sum(1 for cycle in self.frees if cycle == self.cycle)
            self.frees = [cycle for cycle in self.frees if cycle > self.cycle]
            # Registered, counting a take of the cycle before
            free = int(not self.hold_free and self.held + taken_before < LA_RECORDS)
            self.held += taken_before
            assert self.held <= LA_RECORDS, f"{self.held} records held"
            dut.la_qr_free.value = free
            await ReadOnly()
            self.free_low_cycles += not free
            taken_before = int(dut.qr_la_take.value)
            if int(dut.ingest_qr_valid.value) and not free and not int(dut.qr_ingest_ready.value):
                group = hp.unpack("qr_in_t", dut.ingest_qr_group.value)
                self.waited += group["soft_en"] and group["layers"] >= 2
            if taken_before:
                assert int(dut.ingest_qr_valid.value) and int(dut.qr_ingest_ready.value), "take without acceptance"
                self.takes.append(self.cycle)
            for kind, valid, data, log in (("grp", dut.qr_la_grp_valid, dut.qr_la_grp, self.grp_writes),
                                           ("ord", dut.qr_la_ord_valid, dut.qr_la_ord, self.ord_writes)):
                if int(valid.value):
                    value = hp.unpack(f"la_{kind}_t", data.value)
                    log.append((self.cycle, value))
                    written.setdefault(value["rec"], set()).add(kind)
                    if len(written[value["rec"]]) == 2:
                        del written[value["rec"]]
                        low, high = self.free_delay
                        self.frees.append(self.cycle + 1 + self.rng.randint(low, high))

    def check_records(self, exact_timing):
        """Every soft group of two or more layers takes the next record and writes it once, as the model gives."""
        soft = [case for case in self.sent if case.soft and case.layers >= 2]
        assert len(self.takes) == len(soft), f"{len(self.takes)} takes for {len(soft)} soft groups"
        grp_by_rec = {}
        ord_by_rec = {}
        bad = []
        timing = {"channel": set(), model.ORDER_NATURAL: set(), model.ORDER_SORTED: set(),
                  model.ORDER_MIN_RESIDUAL: set()}
        writes = sorted([(c, "grp", v) for c, v in self.grp_writes] + [(c, "ord", v) for c, v in self.ord_writes],
                        key=lambda item: item[0])
        pending = {}
        for number, (case, take) in enumerate(zip(soft, self.takes)):
            assert take == case.accepted, f"soft group {number}: take in cycle {take}, accepted in {case.accepted}"
            pending[take] = (number % LA_RECORDS, case)
        # Match each write to the latest take of its record before it
        owner = {}
        events = sorted([(c, 0, "take", pending[c]) for c in pending] + [(c, 1, kind, v) for c, kind, v in writes],
                        key=lambda item: (item[0], item[1]))
        for cycle, _, kind, value in events:
            if kind == "take":
                rec, case = value
                if rec in owner and not (owner[rec][1] and owner[rec][2]):
                    bad.append(f"record {rec} taken again in cycle {cycle} before its writes")
                owner[rec] = [case, False, False]
                continue
            rec = value["rec"]
            if rec not in owner:
                bad.append(f"cycle {cycle}: {kind} write of record {rec}, never taken")
                continue
            entry = owner[rec]
            case = entry[0]
            grp, order = record_of(case)
            pilot = case.accepted - PILOT_TO_ACCEPT
            if kind == "grp":
                if entry[1]:
                    bad.append(f"record {rec}: channel written twice")
                entry[1] = True
                got = dict(value)
                got["rec"] = 0
                if got != grp:
                    bad.append(f"record {rec} group {case.grp} layers {case.layers}: channel "
                               f"{self.diff_grp(grp, got)}")
                timing["channel"].add(cycle - pilot)
                grp_by_rec[rec] = cycle
            else:
                if entry[2]:
                    bad.append(f"record {rec}: order written twice")
                entry[2] = True
                if value["order"] != order:
                    bad.append(f"record {rec} mode {case.mode} layers {case.layers}: order {value['order']}, "
                               f"model {order}")
                timing[case.mode].add(cycle - pilot)
                ord_by_rec[rec] = cycle
        for rec, (case, channel, order) in owner.items():
            if not (channel and order):
                bad.append(f"record {rec} group {case.grp}: channel written {channel}, order written {order}")
        self.dut._log.info("record writes, cycles from the pilot beat: " +
                           ", ".join(f"{name} {sorted(values)}" for name, values in timing.items() if values))
        assert not bad, f"{len(bad)} record faults: " + " | ".join(bad[:6])
        if exact_timing:
            assert timing["channel"] <= {PILOT_TO_CHANNEL}, timing["channel"]
            assert timing[model.ORDER_MIN_RESIDUAL] <= {PILOT_TO_ORDER[model.ORDER_MIN_RESIDUAL]}, timing
            for mode in (model.ORDER_NATURAL, model.ORDER_SORTED):
                low = PILOT_TO_ORDER[mode]
                assert all(low <= value <= low + ORDER_WAIT_MAX for value in timing[mode]), timing
        return timing

    @staticmethod
    def diff_grp(expected, got):
        if expected["sh"] != got["sh"]:
            return f"sh {got['sh']}, model {expected['sh']}"
        for l in range(MAX_LAYERS):
            if expected["h"][l] != got["h"][l]:
                return f"h[{l}] {got['h'][l]}, model {expected['h'][l]}"
        for i in range(MAX_LAYERS):
            for j in range(MAX_LAYERS):
                if expected["g"][i][j] != got["g"][i][j]:
                    return f"G[{i}][{j}] {got['g'][i][j]}, model {expected['g'][i][j]}"
        return "differs"


def soft_case(rng, grp, soft, layers=None, mode=None, kind=None):
    case = make_case(rng, grp, kind, layers, rng.randint(0, 2) if mode is None else mode, soft=soft)
    case.soft = soft
    return case


@cocotb.test()
async def test_records(dut):
    """Soft and hard groups of every mode and layer count: record takes, channel and order writes against the model."""
    bench = RecordBench(dut, seed_of("records"))
    await bench.start()
    cases = []
    grp = 0
    for mode in MODES:
        for layers in range(1, MAX_LAYERS + 1):
            for kind in KINDS:
                cases.append(soft_case(bench.rng, grp % GRP_ENTRIES, 1, layers, mode, kind))
                grp += 1
    cases += [soft_case(bench.rng, i % GRP_ENTRIES, bench.rng.randint(0, 1)) for i in range(120)]
    await bench.run(cases)
    bench.check()
    timing = bench.check_records(exact_timing=True)
    for mode in MODES:
        assert timing[mode], f"no order write seen in mode {mode}"


@cocotb.test()
async def test_records_rate(dut):
    """Soft four-layer groups of all three modes at the sustained rate, so that order writes meet."""
    bench = RecordBench(dut, seed_of("records_rate"))
    await bench.start()
    cases = [soft_case(bench.rng, i % GRP_ENTRIES, 1, MAX_LAYERS, bench.rng.randint(0, 2), "random")
             for i in range(160)]
    await bench.run(cases)
    gaps = [b - a for a, b in zip(bench.accept_cycles, bench.accept_cycles[1:])]
    assert max(gaps) <= SPACING, f"accept gaps {sorted(set(gaps))}"
    bench.check()
    timing = bench.check_records(exact_timing=True)
    dut._log.info(f"order write delays seen {timing}")


@cocotb.test()
async def test_records_backpressure(dut):
    """Records freed late, so that QR waits for one, with input gaps and both outputs stalling."""
    bench = RecordBench(dut, seed_of("records_backpressure"))
    bench.in_gap = 0.2
    bench.rstore_ready_p = 0.4
    bench.rotate_ready_p = 0.6
    bench.free_delay = (0, 400)
    await bench.start()
    cases = [soft_case(bench.rng, i % GRP_ENTRIES, int(bench.rng.random() < 0.8)) for i in range(150)]
    await bench.run(cases, limit=150 * 300)
    bench.check()
    bench.check_records(exact_timing=False)
    dut._log.info(f"la_qr_free low in {bench.free_low_cycles} cycles, a soft group waited {bench.waited}")
    assert bench.waited > 0, "no soft group ever waited for a record"


@cocotb.test()
async def test_records_free_held_low(dut):
    """With la_qr_free low a soft group waits at the input while the groups ahead run on and leave."""
    bench = RecordBench(dut, seed_of("records_free_low"))
    await bench.start()
    rng = bench.rng
    ahead = [soft_case(rng, 0, 0, MAX_LAYERS, model.ORDER_MIN_RESIDUAL, "random"),
             soft_case(rng, 1, 1, 1, model.ORDER_SORTED, "random"),
             soft_case(rng, 2, 1, 2, model.ORDER_NATURAL, "random")]
    blocked = soft_case(rng, 3, 1, 3, model.ORDER_SORTED, "random")
    behind = soft_case(rng, 4, 0, 2, model.ORDER_NATURAL, "random")
    await ClockCycles(dut.clk, 2)
    for case in ahead:
        bench.todo.append(case)
    while len(bench.sent) < 3:
        await RisingEdge(dut.clk)
    bench.hold_free = True
    await ClockCycles(dut.clk, 2)
    bench.todo.append(blocked)
    bench.todo.append(behind)
    hold_cycles = 200
    for _ in range(hold_cycles):
        await RisingEdge(dut.clk)
        assert blocked.accepted < 0, f"soft group accepted in cycle {blocked.accepted} with la_qr_free low"
    # The groups ahead left while the soft group waited
    assert len(bench.rstore_seen) == 3 and len(bench.rotate_seen) == 3, "QR's pipeline stopped"
    assert bench.waited >= hold_cycles - 2, f"soft group offered in only {bench.waited} cycles"
    release = bench.cycle
    bench.hold_free = False
    while behind.accepted < 0:
        await RisingEdge(dut.clk)
    await bench.run([])
    assert release < blocked.accepted <= release + 3, f"released in {release}, accepted in {blocked.accepted}"
    assert behind.accepted >= blocked.accepted + SPACING
    bench.check()
    bench.check_records(exact_timing=True)


@cocotb.test()
async def test_records_orders_meet(dut):
    """Minimum-residual, sorted and natural order writes due in one cycle go out in that order on three cycles."""
    bench = RecordBench(dut, seed_of("records_meet"))
    await bench.start()
    rng = bench.rng
    first = PILOT_TO_ORDER[model.ORDER_MIN_RESIDUAL]
    plan = [(model.ORDER_MIN_RESIDUAL, 0),
            (model.ORDER_SORTED, first - PILOT_TO_ORDER[model.ORDER_SORTED]),
            (model.ORDER_NATURAL, first - PILOT_TO_ORDER[model.ORDER_NATURAL])]
    cases = [soft_case(rng, grp, 1, MAX_LAYERS, mode, "random") for grp, (mode, _) in enumerate(plan)]
    await ClockCycles(dut.clk, 2)
    bench.todo.append(cases[0])
    while cases[0].accepted < 0:
        await RisingEdge(dut.clk)
    for case, (_, offset) in zip(cases[1:], plan[1:]):
        while bench.cycle < cases[0].accepted + offset - 1:
            await RisingEdge(dut.clk)
        bench.todo.append(case)
        while case.accepted < 0:
            await RisingEdge(dut.clk)
        assert case.accepted == cases[0].accepted + offset, (case.accepted - cases[0].accepted, offset)
    await bench.run([])
    bench.check()
    bench.check_records(exact_timing=True)
    seen = [(cycle - cases[0].accepted + PILOT_TO_ACCEPT, value["rec"]) for cycle, value in bench.ord_writes]
    assert seen == [(first, 0), (first + 1, 1), (first + 2, 2)], seen
