import ast
import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

import hsd_lookahead
import hsd_model as model
import hsd_pack as hp
from hsd_channel import noise_variance, random_channel, random_symbols, received

PERIOD_NS = 2.604
DRIVE_DELAY_NS = 0.5  # registered outputs have settled by then
MAX_LAYERS = hp.param("MAX_LAYERS")
NUM_ANT = hp.param("NUM_ANT")
GRP_ENTRIES = hp.param("RSTORE_ENTRIES")
LLR_BYTES = hp.param("MAX_BITS")
RECORDS = hp.param("LA_RECORDS")
PATH_DEPTH = hp.param("LA_PATH_DEPTH")
SEQ_MASK = (1 << hp.param("SEQ_W")) - 1
QMS = (2, 4, 6, 8)
MODES = (model.ORDER_NATURAL, model.ORDER_SORTED, model.ORDER_MIN_RESIDUAL)
IN_MIN = -(1 << 15)
IN_MAX = (1 << 15) - 1
QR_SPACING = 16
RATE_CYCLES = 2
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases", "lookahead_paths.txt")
FREE_AFTER_RESET = 1  # la_qr_free is registered

# QR's steps, counted from its acceptance of a group; QR holds every step
# while its own output stalls
GRP_STEP = 6
ORD_STEP = {
    model.ORDER_NATURAL: 0,
    model.ORDER_SORTED: 34,
    model.ORDER_MIN_RESIDUAL: 83,
}
ORD_PRIORITY = (model.ORDER_MIN_RESIDUAL, model.ORDER_SORTED, model.ORDER_NATURAL)


# STIMULUS


@dataclass
class Group:
    layers: int
    qm: int
    mode: int
    H: list
    sh: int = 0
    gram: list = None
    order: list = None
    reached: bool = True  # QR took it, so it has a record
    entry: int = 0  # R store entry, the tag's grp
    alloc: int = 0
    rec: int = -1
    res: list = field(default_factory=list)
    taken: int = -1
    grp_written: int = -1
    ord_written: int = -1
    closed: int = -1  # cycle its last RE was accepted


@dataclass
class Re:
    value: dict
    group: Group
    expected: dict = None
    accepted: int = -1
    left: int = -1

    @property
    def seq(self):
        return self.value["tag"]["seq"]

    @property
    def erased(self):
        return bool(self.value["tag"]["erased"])

    @property
    def last(self):
        return bool(self.value["tag"]["last_in_group"])


def rand_signed(rng, width):
    return rng.randint(-(1 << (width - 1)), (1 << (width - 1)) - 1)


def gram_of(H, layers, sh):
    hn = [[(H[a][l][0] << sh, H[a][l][1] << sh) for l in range(layers)] for a in range(NUM_ANT)]
    gram = [[(0, 0)] * layers for _ in range(layers)]
    for i in range(layers):
        for j in range(layers):
            re = sum(hn[a][i][0] * hn[a][j][0] + hn[a][i][1] * hn[a][j][1] for a in range(NUM_ANT))
            im = sum(hn[a][i][0] * hn[a][j][1] - hn[a][i][1] * hn[a][j][0] for a in range(NUM_ANT))
            gram[i][j] = (re, im)
    return gram


def channel(rng, nrng, layers, qm, kind):
    if kind == "lsb":
        # Every part at one LSB or zero gives sh = 15 and the largest z
        return [[(rng.choice([-1, 1]), rng.choice([-1, 0, 1])) for _ in range(layers)] for _ in range(NUM_ANT)]
    if kind == "zero":
        return [[(0, 0)] * layers for _ in range(NUM_ANT)]
    if kind == "peak":
        return [[(-1, -1)] * layers for _ in range(NUM_ANT)]
    if kind.startswith("sh"):
        # Parts up to a peak that gives exactly this exponent, with the peak itself in one part
        low = 1 << (15 - int(kind[2:]))
        peak = min(-IN_MIN, low + rng.randrange(low))
        top = min(peak, IN_MAX)
        H = [[(rng.randint(-peak, top), rng.randint(-peak, top)) for _ in range(layers)] for _ in range(NUM_ANT)]
        H[rng.randrange(NUM_ANT)][rng.randrange(layers)] = (rng.choice([-peak, top]) if top == peak else -peak, 0)
        return H
    H = random_channel(nrng, layers, qm, rng.choice([2048.0, 600.0, 40.0, 9000.0, 40000.0]))
    if kind == "equal":
        src, dst = rng.sample(range(layers), 2)
        for a in range(NUM_ANT):
            H[a][dst] = H[a][src]
    elif kind == "column":
        col = rng.randrange(layers)
        for a in range(NUM_ANT):
            H[a][col] = (0, 0)
    return H


def make_group(rng, nrng, layers, qm, mode, kind="random", order=None):
    H = channel(rng, nrng, layers, qm, kind)
    pilot = [(rand_signed(rng, 16), rand_signed(rng, 16)) for _ in range(NUM_ANT)]
    qr = model.qr_group(H, layers, mode, qm=qm, pilot=pilot, fixed_order=order)
    return Group(layers, qm, mode, H, qr.sh, gram_of(H, layers, qr.sh), list(qr.order))


def random_la(rng, layers, qm, kind):
    count = layers * qm
    if kind == "certain":
        values = [rng.choice([-128, -127, 127]) for _ in range(count)]
    elif kind == "zero":
        values = [0] * count
    else:
        values = [rng.choice([rng.randint(-128, 127), rng.randint(-8, 8)]) for _ in range(count)]
    # Bytes past the RE's own count are junk that the unit must ignore
    values += [rand_signed(rng, 8) for _ in range(LLR_BYTES - count)]
    return sum((v & 0xFF) << (8 * n) for n, v in enumerate(values))


def random_y(rng, nrng, group, nv, kind):
    if kind == "full":
        return [(rng.choice([IN_MIN, IN_MAX]), rng.choice([IN_MIN, IN_MAX])) for _ in range(NUM_ANT)]
    if kind == "peak":
        return [(IN_MIN, IN_MIN)] * NUM_ANT
    if kind == "random" and rng.random() < 0.3:
        return [(rand_signed(rng, 16), rand_signed(rng, 16)) for _ in range(NUM_ANT)]
    sigma2 = model.nv_sigma2(nv)
    return received(nrng, group.H, random_symbols(nrng, group.layers, group.qm), min(sigma2, 1e9))


def random_nv(rng, layers):
    kind = rng.random()
    if kind < 0.5:
        return model.nv_field(noise_variance(layers, 2048.0, rng.uniform(-5.0, 40.0)))
    if kind < 0.6:
        return rng.randrange(16) << 12
    if kind < 0.7:
        return rng.randrange(1, 8)
    return rng.randrange(1 << 16)


def re_value(rng, seq, group, index, first, last, erased, y, nv, la, zapr):
    value = hp.zero("rx_re_t")
    tag = value["tag"]
    tag["cfg"].update(
        layers=group.layers,
        qm=group.qm,
        radius_mode=rng.randint(0, 1),
        unlimited=rng.randint(0, 1),
        soft_en=1,
        post=rng.randint(0, 1),
        frac=rng.randint(0, 3),
        apr_frac=rng.randint(0, 3),
        avg=rng.randint(group.layers, 512),
        cap=512,
        clip=rng.randint(1, 127),
    )
    tag.update(
        seq=seq & SEQ_MASK,
        alloc=group.alloc,
        grp=group.entry,
        index=index,
        first_in_group=int(first),
        last_in_group=int(last),
        last_in_alloc=rng.randint(0, 1),
        erased=int(erased),
        zapr=int(zapr),
        arrival=rng.randrange(1 << 24),
    )
    value["y"] = [{"re": re, "im": im} for re, im in y]
    value["nv"] = nv
    value["la"] = la
    return value


class Traffic:
    """Groups and their soft REs in input order, with the path expected of each RE."""

    def __init__(self, rng):
        self.rng = rng
        self.nrng = np.random.default_rng(rng.randrange(1 << 32))
        self.groups = []
        self.res = []
        self.seq = rng.randrange(1 << 16)

    def add(self, group, count, erase=(), y_kind="random", la_kind="random", zapr_rate=0.05, nv=None):
        """Appends a group of `count` REs; `erase` holds the indices of its erased REs."""
        rng = self.rng
        group.entry = len(self.groups) % GRP_ENTRIES
        group.alloc = rng.randrange(16)
        self.groups.append(group)
        for index in range(count):
            re_nv = random_nv(rng, group.layers) if nv is None else nv
            y = random_y(rng, self.nrng, group, re_nv, y_kind)
            la = random_la(rng, group.layers, group.qm, la_kind)
            zapr = rng.random() < zapr_rate
            last = index == count - 1 and group.reached
            value = re_value(rng, self.seq, group, index, index == 0, last, index in erase, y, re_nv, la, zapr)
            re = Re(value, group)
            re.expected = self.expect(re)
            group.res.append(re)
            self.res.append(re)
            self.seq += 1
        return group

    def add_random(self, count, layers=None, qm=None, mode=None, sizes=(1, 2, 4, 6, 12), erase_rate=0.03,
                   stray_rate=0.03, cut_rate=0.03):
        rng = self.rng
        for _ in range(count):
            size_l = layers or rng.randint(2, MAX_LAYERS)
            size_q = qm or rng.choice(QMS)
            size_m = rng.choice(MODES) if mode is None else mode
            kind = rng.choices(["random", "lsb", "zero", "equal", "column", "spread"], [0.6, 0.05, 0.03, 0.06, 0.06, 0.2])[0]
            if kind == "spread":
                kind = f"sh{rng.randrange(16)}"
            group = make_group(rng, self.nrng, size_l, size_q, size_m, kind)
            count_re = rng.choice(sizes)
            if rng.random() < stray_rate:
                group.reached = False
                self.add(group, count_re, erase=range(count_re))
                continue
            erase = {n for n in range(count_re) if rng.random() < erase_rate}
            if rng.random() < cut_rate:
                erase |= set(range(rng.randrange(count_re), count_re))
            self.add(group, count_re, erase=erase, y_kind="full" if kind == "lsb" else "random",
                     la_kind=rng.choice(["random", "random", "certain", "zero"]))

    def expect(self, re):
        value = hp.zero("la_path_t")
        value["seq"] = re.seq
        if re.erased:
            return value
        path = expected_path(**model_inputs(re))
        for k in range(1, re.group.layers):
            value["path"][k - 1] = {"i": path[k][0], "q": path[k][1]}
        return value

    def records(self):
        return [group for group in self.groups if group.reached]


def model_inputs(re):
    tag = re.value["tag"]
    group = re.group
    return dict(sh=group.sh, H=group.H, gram=group.gram, order=group.order, layers=group.layers, qm=group.qm,
                y=[(ant["re"], ant["im"]) for ant in re.value["y"]], nv=re.value["nv"],
                la=la_bytes(re.value["la"]), apr_frac=tag["cfg"]["apr_frac"], zapr=bool(tag["zapr"]))


def expected_path(sh, H, gram, order, layers, qm, y, nv, la, apr_frac, zapr):
    """Path by level of a searched RE from the bit-true model, which forms sh and G from H as QR does."""
    record = hsd_lookahead.group_record(H, layers)
    if (record.sh, record.gram) != (sh, gram):
        raise RuntimeError(f"the testbench's record (sh {sh}) is not the model's (sh {record.sh})")
    return hsd_lookahead.lookahead(H, y, nv, layers, qm, order, la, apr_frac, zapr=zapr)


def la_bytes(la):
    return [((la >> (8 * n)) & 0xFF) - (256 if (la >> (8 * n)) & 0x80 else 0) for n in range(LLR_BYTES)]


def grp_value(rng, group, junk):
    """Channel part of a record; with junk, the lower triangle of G, which the unit must ignore, is random."""
    value = hp.zero("la_grp_t")
    value["rec"] = group.rec
    value["sh"] = group.sh
    size = group.layers
    for l in range(size):
        for a in range(NUM_ANT):
            re, im = group.H[a][l]
            value["h"][l][a] = {"re": re, "im": im}
        for j in range(size):
            if j >= l:
                re, im = group.gram[l][j]
            else:
                re, im = (rand_signed(rng, 37), rand_signed(rng, 37)) if junk else (0, 0)
            value["g"][l][j] = {"re": re, "im": im}
    return value


def ord_value(rng, group, junk):
    value = hp.zero("la_ord_t")
    value["rec"] = group.rec
    value["order"] = list(group.order) + [rng.randrange(MAX_LAYERS) if junk else 0
                                          for _ in range(MAX_LAYERS - group.layers)]
    return value


# HARNESS


def diff_fields(expected, got, path="path"):
    if isinstance(expected, dict):
        return [line for name in expected for line in diff_fields(expected[name], got[name], f"{path}.{name}")]
    if isinstance(expected, list):
        return [line for n, (e, g) in enumerate(zip(expected, got)) for line in diff_fields(e, g, f"{path}[{n}]")]
    return [] if expected == got else [f"{path}: expected {expected}, got {got}"]


def path_compare(re, got):
    """Compares seq and levels L-1 to 1; levels above L-1 are free for a searched RE."""
    expected = re.expected
    levels = MAX_LAYERS - 1 if re.erased else re.group.layers - 1
    diffs = diff_fields(expected["seq"], got["seq"], "seq")
    for k in range(1, levels + 1):
        diffs += diff_fields(expected["path"][k - 1], got["path"][k - 1], f"level {k}")
    return diffs


class Harness:
    def __init__(self, dut, rng, in_gap=0.0, out_stall=0.0, qr_gap=0.0, qr_stall=0.0, junk=0.5):
        self.dut = dut
        self.rng = rng
        self.in_gap = in_gap
        self.out_stall = out_stall
        self.qr_gap = qr_gap
        self.qr_stall = qr_stall
        self.junk = junk
        self.cycle = 0
        self.pending = deque()
        self.received = []
        self.errors = []
        self.takes = []  # cycle of every take since reset
        self.free_low = 0  # cycles with la_qr_free low after reset
        self.hold_res = False
        self.staged = PATH_DEPTH  # REs taken and not yet popped, at most
        self.tasks = []

    # Start and reset

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        self.idle()
        await self.reset()

    def idle(self):
        dut = self.dut
        dut.qr_la_take.value = 0
        dut.qr_la_grp_valid.value = 0
        dut.qr_la_grp.value = 0
        dut.qr_la_ord_valid.value = 0
        dut.qr_la_ord.value = 0
        dut.ingest_la_valid.value = 0
        dut.ingest_la_re.value = 0
        dut.rotate_la_ready.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await ReadOnly()
            assert int(dut.la_qr_free.value) == 0, "la_qr_free high in reset"
            assert int(dut.la_ingest_ready.value) == 0, "RE ready in reset"
            assert int(dut.la_rotate_valid.value) == 0, "path valid in reset"
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def launch(self, traffic):
        self.tasks = [cocotb.start_soon(coro) for coro in
                      (self._count(), self.drive_qr(traffic.records()), self.drive_res(traffic.res),
                       self.monitor(), self.check_free(traffic.records()))]

    async def stop(self):
        # Drop every port in the current cycle, so that no pulse driven before the stop is seen twice
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        await Timer(1, unit="ps")
        self.idle()

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def _drive_point(self):
        await RisingEdge(self.dut.clk)
        await Timer(DRIVE_DELAY_NS, unit="ns")

    # QR

    async def drive_qr(self, records):
        """Takes a record per group while la_qr_free is high, then writes its channel part and its order.

        Writes fall on QR's steps, which stop while QR's output stalls. Orders that meet in one cycle go
        out one per cycle, minimum-residual first.
        """
        dut = self.dut
        rng = self.rng
        writes = []  # (QR step time, kind, group)
        queue = deque(records)
        step_time = 0
        next_accept = 0
        stall = 0
        cycle = 0
        await Timer(DRIVE_DELAY_NS, unit="ns")
        while True:
            if stall:
                stall -= 1
            elif rng.random() < self.qr_stall:
                stall = rng.randint(0, 6)
            else:
                step_time += 1

            take = 0
            if queue and not stall and step_time >= next_accept and int(dut.la_qr_free.value) == 1:
                group = queue.popleft()
                group.rec = len(self.takes) % RECORDS
                group.taken = cycle
                self.takes.append(cycle)
                take = 1
                writes.append((step_time + 1 + GRP_STEP, "grp", group))
                writes.append((step_time + 1 + ORD_STEP[group.mode], "ord", group))
                next_accept = step_time + QR_SPACING
                while rng.random() < self.qr_gap:
                    next_accept += rng.randint(1, QR_SPACING)
            dut.qr_la_take.value = take

            due = [item for item in writes if item[0] <= step_time]
            grp_due = [item for item in due if item[1] == "grp"]
            ord_due = sorted((item for item in due if item[1] == "ord"),
                             key=lambda item: (ORD_PRIORITY.index(item[2].mode), item[0]))
            dut.qr_la_grp_valid.value = int(bool(grp_due))
            dut.qr_la_ord_valid.value = int(bool(ord_due))
            if grp_due:
                writes.remove(grp_due[0])
                group = grp_due[0][2]
                group.grp_written = cycle
                dut.qr_la_grp.value = hp.pack("la_grp_t", grp_value(rng, group, rng.random() < self.junk))
            if ord_due:
                writes.remove(ord_due[0])
                group = ord_due[0][2]
                group.ord_written = cycle
                dut.qr_la_ord.value = hp.pack("la_ord_t", ord_value(rng, group, rng.random() < self.junk))

            await self._drive_point()
            cycle = self.cycle

    # Ingest

    async def drive_res(self, res):
        dut = self.dut
        await Timer(DRIVE_DELAY_NS, unit="ns")
        for re in res:
            # Ingest stages at most LA_PATH_DEPTH REs, so no more wait for rotation
            while self.hold_res or len(self.pending) >= self.staged or self.rng.random() < self.in_gap:
                dut.ingest_la_valid.value = 0
                await self._drive_point()
            dut.ingest_la_valid.value = 1
            dut.ingest_la_re.value = hp.pack("rx_re_t", re.value)
            while True:
                await ReadOnly()
                fire = int(dut.la_ingest_ready.value) == 1
                if fire:
                    re.accepted = self.cycle
                    if re.last:
                        re.group.closed = self.cycle
                    if (re.last or not re.erased) and not 0 <= re.group.grp_written <= re.accepted:
                        self.errors.append(f"seq {re.seq} taken in cycle {re.accepted} before its channel part")
                    self.pending.append(re)
                await self._drive_point()
                if fire:
                    break
            dut.ingest_la_valid.value = 0

    # Rotation

    async def monitor(self):
        dut = self.dut
        await Timer(DRIVE_DELAY_NS, unit="ns")
        dut.rotate_la_ready.value = 1
        while True:
            await ReadOnly()
            if int(dut.la_rotate_valid.value) and int(dut.rotate_la_ready.value):
                got = hp.unpack("la_path_t", dut.la_rotate_path.value.to_unsigned())
                if not self.pending:
                    self.errors.append(f"cycle {self.cycle}: path with no RE taken")
                else:
                    re = self.pending.popleft()
                    re.left = self.cycle
                    diffs = path_compare(re, got)
                    if not re.erased and not 0 <= re.group.ord_written < re.left:
                        diffs.append(f"left in cycle {re.left} before its order")
                    if diffs:
                        self.errors.append(f"seq {re.seq} L {re.group.layers} qm {re.group.qm} "
                                           f"mode {re.group.mode}: " + "; ".join(diffs[:4]))
                        dut._log.info("seq %d, model inputs %s", re.seq, model_inputs(re))
                    self.received.append(re)
            await self._drive_point()
            dut.rotate_la_ready.value = 0 if self.rng.random() < self.out_stall else 1

    # Records

    async def check_free(self, records):
        """la_qr_free must be low while LA_RECORDS records are taken that cannot have been freed yet.

        A record can be freed only once its last RE is taken and its order written, so the records taken
        before this cycle less those that meet both by the cycle before are a lower bound of the records held.
        """
        dut = self.dut
        while True:
            await ReadOnly()
            cycle = self.cycle
            free = int(dut.la_qr_free.value)
            if not free:
                self.free_low += 1
            taken = sum(1 for at in self.takes if at < cycle)
            closable = sum(1 for group in records if 0 <= group.taken and 0 <= group.closed < cycle
                           and 0 <= group.ord_written < cycle)
            if free and taken - closable >= RECORDS:
                self.errors.append(f"cycle {cycle}: la_qr_free high with {taken - closable} records held")
            await RisingEdge(dut.clk)

    # Completion

    async def wait_done(self, traffic, limit=None):
        total = len(traffic.res)
        limit = limit or 60 * total + 400
        for _ in range(limit):
            if len(self.received) >= total:
                break
            await RisingEdge(self.dut.clk)
        assert not self.errors, f"{len(self.errors)} errors, first: " + " | ".join(self.errors[:4])
        assert len(self.received) == total, f"{len(self.received)} of {total} paths left the unit"
        assert self.pending == deque(), f"{len(self.pending)} REs still pending"

        # Every record is freed once the traffic has drained
        await ClockCycles(self.dut.clk, 4)
        await ReadOnly()
        assert int(self.dut.la_qr_free.value) == 1, "la_qr_free low after every group closed"
        records = traffic.records()
        assert all(group.taken >= 0 and group.grp_written >= 0 and group.ord_written >= 0 for group in records)

    async def finish(self, traffic):
        await self.wait_done(traffic)
        searched = sum(1 for re in traffic.res if not re.erased)
        self.dut._log.info("%d groups (%d with a record), %d REs (%d searched), %d takes",
                           len(traffic.groups), len(traffic.records()), len(traffic.res), searched,
                           len(self.takes))
        await self.stop()


async def run(dut, traffic, rng, **options):
    harness = Harness(dut, rng, **options)
    await harness.start()
    harness.launch(traffic)
    await harness.finish(traffic)
    return harness


# TESTS


@cocotb.test()
async def random_paths(dut):
    """Random soft groups in every size, modulation and order mode give the model's paths under backpressure."""
    rng = random.Random(cocotb.RANDOM_SEED)
    traffic = Traffic(rng)
    traffic.add_random(120)
    await run(dut, traffic, rng, in_gap=0.3, out_stall=0.3, qr_gap=0.3, qr_stall=0.05)


@cocotb.test()
async def sizes_modulations_modes(dut):
    """Every layer count from 2 to 4, every modulation and every order mode give the model's paths."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    traffic = Traffic(rng)
    seen = set()
    for layers in range(2, MAX_LAYERS + 1):
        for qm in QMS:
            for mode in MODES:
                group = make_group(rng, traffic.nrng, layers, qm, mode)
                traffic.add(group, rng.choice([2, 4, 6]), zapr_rate=0.0)
                seen.add((layers, qm, mode))
    harness = await run(dut, traffic, rng, in_gap=0.2, out_stall=0.2)
    checked = {(re.group.layers, re.group.qm, re.group.mode) for re in harness.received if not re.erased}
    assert checked == seen == {(l, q, m) for l in range(2, MAX_LAYERS + 1) for q in QMS for m in MODES}


@cocotb.test()
async def full_scale_z(dut):
    """Channel parts of one LSB (sh = 15) and full-scale y, the largest z * 2^sh, give the model's paths."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    traffic = Traffic(rng)
    for layers in range(2, MAX_LAYERS + 1):
        for qm in QMS:
            group = make_group(rng, traffic.nrng, layers, qm, rng.choice(MODES), "lsb")
            assert group.sh == 15
            traffic.add(group, 4, y_kind="full", la_kind=rng.choice(["random", "zero", "certain"]), zapr_rate=0.0)

        # H = -1 and y = -2^15 on every antenna and part give z 2^sh = 2^48 on every layer
        group = make_group(rng, traffic.nrng, layers, rng.choice(QMS), rng.choice(MODES), "peak")
        traffic.add(group, 2, y_kind="peak", la_kind="zero", zapr_rate=0.0)

    peak = 0
    for re in traffic.res:
        H, sh = re.group.H, re.group.sh
        for l in range(re.group.layers):
            z = sum(H[a][l][0] * ant["re"] + H[a][l][1] * ant["im"] for a, ant in enumerate(re.value["y"]))
            peak = max(peak, abs(z) << (2 * sh))
    assert peak == 1 << 48, f"largest z 2^sh is {peak}"
    await run(dut, traffic, rng, in_gap=0.1, out_stall=0.1)


@cocotb.test()
async def every_exponent(dut):
    """Channels at every exponent sh from 0 to 15 give the model's paths."""
    rng = random.Random(cocotb.RANDOM_SEED + 13)
    traffic = Traffic(rng)
    for sh in range(16):
        for layers in range(2, MAX_LAYERS + 1):
            group = make_group(rng, traffic.nrng, layers, rng.choice(QMS), rng.choice(MODES), f"sh{sh}")
            traffic.add(group, 2, zapr_rate=0.0)
    assert {group.sh for group in traffic.groups} == set(range(16))
    await run(dut, traffic, rng, in_gap=0.2, out_stall=0.2)


@cocotb.test()
async def extreme_apriori(dut):
    """Near-certain, zero and ZAPR a priori, each across layer counts and modulations, give the model's paths."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    traffic = Traffic(rng)
    for la_kind, zapr_rate in (("certain", 0.0), ("zero", 0.0), ("random", 1.0)):
        for layers in range(2, MAX_LAYERS + 1):
            for qm in QMS:
                group = make_group(rng, traffic.nrng, layers, qm, rng.choice(MODES))
                traffic.add(group, 3, la_kind=la_kind, zapr_rate=zapr_rate)
    await run(dut, traffic, rng, in_gap=0.2, out_stall=0.2)


@cocotb.test()
async def zero_diagonal(dut):
    """Equal columns, a zero column and an all-zero channel give the model's paths."""
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    traffic = Traffic(rng)
    for kind in ("equal", "column", "zero"):
        for layers in range(2, MAX_LAYERS + 1):
            for mode in MODES:
                group = make_group(rng, traffic.nrng, layers, rng.choice(QMS), mode, kind)
                traffic.add(group, 3, zapr_rate=0.0)
    await run(dut, traffic, rng, in_gap=0.2, out_stall=0.2)


@cocotb.test()
async def earlier_mismatches(dut):
    """The REs whose paths once differed from the model, mostly at alpha near zero or at near ties, now match."""
    rng = random.Random(cocotb.RANDOM_SEED + 12)
    traffic = Traffic(rng)
    with open(CASES) as handle:
        cases = [ast.literal_eval(line) for line in handle if line.strip()]
    for case in cases:
        qr = model.qr_group(case["H"], case["layers"], model.ORDER_NATURAL, fixed_order=case["order"])
        group = Group(case["layers"], case["qm"], model.ORDER_NATURAL, case["H"], qr.sh,
                      gram_of(case["H"], case["layers"], qr.sh), list(qr.order))
        traffic.add(group, 1, zapr_rate=0.0)
        re = traffic.res[-1]
        re.value["tag"]["zapr"] = int(case["zapr"])
        re.value["tag"]["cfg"]["apr_frac"] = case["apr_frac"]
        re.value["y"] = [{"re": part_re, "im": part_im} for part_re, part_im in case["y"]]
        re.value["nv"] = case["nv"]
        re.value["la"] = sum((v & 0xFF) << (8 * n) for n, v in enumerate(case["la"]))
        re.expected = traffic.expect(re)
    await run(dut, traffic, rng, in_gap=0.2, out_stall=0.2)
    assert len(traffic.res) == len(cases) > 0


@cocotb.test()
async def records_full(dut):
    """With no RE taken, QR takes LA_RECORDS records at its own rate, then waits on a low la_qr_free."""
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    traffic = Traffic(rng)
    count = RECORDS + 4
    for _ in range(count):
        traffic.add(make_group(rng, traffic.nrng, rng.randint(2, 4), rng.choice(QMS), rng.choice(MODES)), 4)
    harness = Harness(dut, rng, in_gap=0.1, out_stall=0.1)
    await harness.start()
    harness.hold_res = True
    harness.launch(traffic)
    await ClockCycles(dut.clk, (RECORDS + 4) * QR_SPACING + 120)

    # The first records go at QR's spacing, and the next take waits
    takes = list(harness.takes)
    assert len(takes) == RECORDS, f"{len(takes)} records taken with no RE in"
    assert all(b - a == QR_SPACING for a, b in zip(takes, takes[1:])), f"takes at {takes}"
    await ReadOnly()
    assert int(dut.la_qr_free.value) == 0, "la_qr_free high with every record taken"
    assert harness.free_low >= 100, f"la_qr_free low for only {harness.free_low} cycles"
    await RisingEdge(dut.clk)

    # Once the REs flow, the waiting groups take the freed records in turn
    harness.hold_res = False
    await harness.finish(traffic)
    records = traffic.records()
    assert [group.rec for group in records] == [n % RECORDS for n in range(count)]
    assert records[RECORDS].taken > records[0].closed, "record taken before any group closed"


@cocotb.test()
async def path_fifo_full(dut):
    """With rotation stalled, LA_PATH_DEPTH paths wait in the FIFO, a further RE is held at the port, and the
    paths leave in order once rotation runs."""
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    traffic = Traffic(rng)
    for _ in range(14):
        traffic.add(make_group(rng, traffic.nrng, rng.randint(2, 4), rng.choice(QMS), rng.choice(MODES)), 6)
    harness = Harness(dut, rng, out_stall=1.0)
    harness.staged = PATH_DEPTH + 1
    await harness.start()
    harness.launch(traffic)
    for _ in range(3000):
        if len(harness.pending) == PATH_DEPTH:
            break
        await RisingEdge(dut.clk)
    assert len(harness.pending) == PATH_DEPTH, f"{len(harness.pending)} REs taken with rotation stalled"
    await ClockCycles(dut.clk, 100)
    await ReadOnly()
    assert len(harness.pending) == PATH_DEPTH, f"{len(harness.pending)} REs taken with {PATH_DEPTH} held"
    assert not harness.received
    assert int(dut.ingest_la_valid.value) == 1, "no further RE offered"
    assert int(dut.la_rotate_valid.value) == 1, "no path offered with the FIFO full"
    await RisingEdge(dut.clk)
    harness.out_stall = 0.2
    await harness.finish(traffic)


@cocotb.test()
async def late_min_residual_order(dut):
    """A minimum-residual group's order arrives after later groups' channel parts and orders, and its REs are
    taken before it."""
    rng = random.Random(cocotb.RANDOM_SEED + 6)
    traffic = Traffic(rng)
    for _ in range(6):
        traffic.add(make_group(rng, traffic.nrng, 4, rng.choice(QMS), model.ORDER_MIN_RESIDUAL), 4)
        for _ in range(rng.randint(2, 4)):
            traffic.add(make_group(rng, traffic.nrng, rng.randint(2, 4), rng.choice(QMS), model.ORDER_NATURAL),
                        rng.choice([1, 2, 4]))
    await run(dut, traffic, rng, in_gap=0.1, out_stall=0.2)
    records = traffic.records()
    late = [n for n, group in enumerate(records) if group.mode == model.ORDER_MIN_RESIDUAL
            and n + 1 < len(records) and records[n + 1].ord_written < group.ord_written]
    assert len(late) >= 5, f"only {len(late)} orders came after a later group's order"
    for n in late:
        assert records[n + 1].grp_written < records[n].ord_written

    # Intake needs no order, so the REs of a group go in while its order is still to come
    early = [group for group in records if group.mode == model.ORDER_MIN_RESIDUAL
             and group.res[0].accepted < group.ord_written]
    assert len(early) >= 5, f"only {len(early)} minimum-residual groups had an RE taken before their order"


@cocotb.test()
async def erased_last_closes(dut):
    """A group whose last RE is erased, and a group whose REs are erased from one on, close their records."""
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    traffic = Traffic(rng)

    # More closing groups than records, so a record that stayed held would hang the run
    for n in range(3 * RECORDS):
        group = make_group(rng, traffic.nrng, rng.randint(2, 4), rng.choice(QMS), rng.choice(MODES))
        count = rng.choice([4, 6, 12])
        if n % 3 == 0:
            erase = {count - 1}
        elif n % 3 == 1:
            erase = set(range(rng.randrange(1, count), count))
        else:
            erase = set(range(count))
        traffic.add(group, count, erase=erase)
    harness = await run(dut, traffic, rng, in_gap=0.2, out_stall=0.2)
    assert len(harness.takes) == 3 * RECORDS
    assert all(group.res[-1].erased for group in traffic.groups)


@cocotb.test()
async def groups_without_record(dut):
    """Erased REs of groups that never reached QR pass as tokens between groups with records."""
    rng = random.Random(cocotb.RANDOM_SEED + 8)
    traffic = Traffic(rng)
    for n in range(24):
        group = make_group(rng, traffic.nrng, rng.randint(2, 4), rng.choice(QMS), rng.choice(MODES))
        count = rng.choice([1, 3, 6, 12])
        if n % 2:
            group.reached = False
            traffic.add(group, count, erase=range(count))
        else:
            traffic.add(group, count)
    harness = await run(dut, traffic, rng, in_gap=0.2, out_stall=0.2)
    assert len(harness.takes) == 12
    strays = [re for re in traffic.res if not re.group.reached]
    assert strays and all(not re.last and re.erased for re in strays)


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic drops records and paths, and traffic offered on every port right after it runs."""
    rng = random.Random(cocotb.RANDOM_SEED + 9)
    traffic = Traffic(rng)
    traffic.add_random(30)
    harness = Harness(dut, rng, in_gap=0.2, out_stall=0.3)
    await harness.start()
    harness.launch(traffic)
    await ClockCycles(dut.clk, 150)
    held = [group for group in traffic.records() if group.taken >= 0 and group.closed < 0]
    assert harness.received and harness.pending and held, "reset did not fall in mid-traffic"
    await harness.stop()
    await harness.reset(cycles=4)

    # A token that needs no record, a group for QR and a ready rotation in the first cycle after reset
    after = Traffic(rng)
    stray = make_group(rng, after.nrng, 3, 4, model.ORDER_NATURAL)
    stray.reached = False
    after.add(stray, 1, erase={0})
    after.add_random(20, stray_rate=0.0)
    fresh = Harness(dut, rng, out_stall=0.2)
    fresh.launch(after)
    await Timer(DRIVE_DELAY_NS, unit="ns")
    await ReadOnly()
    assert int(dut.ingest_la_valid.value) == 1 and int(dut.rotate_la_ready.value) == 1
    fresh.in_gap = 0.2
    for _ in range(FREE_AFTER_RESET):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.la_qr_free.value) == 1, "la_qr_free still low after reset"
    await fresh.finish(after)
    assert fresh.takes[0] <= FREE_AFTER_RESET, f"first take {fresh.takes[0]} cycles after reset"
    assert after.records()[0].rec == 0


@cocotb.test()
async def rate(dut):
    """With records and orders in place, REs are taken and leave at one every 2 cycles."""
    rng = random.Random(cocotb.RANDOM_SEED + 10)
    for layers, qm in ((4, 8), (None, None)):
        traffic = Traffic(rng)
        for _ in range(16):
            group = make_group(rng, traffic.nrng, layers or rng.randint(2, 4), qm or rng.choice(QMS),
                               model.ORDER_NATURAL)
            traffic.add(group, 12, zapr_rate=0.0)
        harness = Harness(dut, rng)
        if layers:
            await harness.start()
        else:
            await harness.reset()
        harness.hold_res = True
        harness.launch(traffic)

        # Wait until every record is taken and written before the REs start
        for _ in range(RECORDS * QR_SPACING + 100):
            if all(group.ord_written >= 0 for group in traffic.records()[:RECORDS]):
                break
            await RisingEdge(dut.clk)
        assert all(group.ord_written >= 0 for group in traffic.records()[:RECORDS]), "records not all written"
        harness.hold_res = False
        await harness.finish(traffic)
        accepted = [re.accepted for re in traffic.res]
        left = [re.left for re in traffic.res]
        total = len(traffic.res)
        latency = [re.left - re.accepted for re in traffic.res]
        dut._log.info("L %s: %d REs taken in %d cycles, left in %d, latency %d to %d", layers or "2 to 4",
                      total, accepted[-1] - accepted[0], left[-1] - left[0], min(latency), max(latency))
        assert accepted[-1] - accepted[0] <= RATE_CYCLES * (total - 1), "REs taken slower than one every 2 cycles"
        assert left[-1] - left[0] <= RATE_CYCLES * (total - 1), "paths left slower than one every 2 cycles"
