"""Unit tests of the search engine against the bit-true model."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import hsd_model as hm
from engine_stim import TIME_MASK, expected, load_bits, make_case
from hsd_channel import random_channel
from hsd_pack import unpack

PERIOD_NS = 2.604


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rnd = random.Random(seed)
        self.rng = np.random.default_rng(seed)
        self.now = 0
        self.sent = {}
        self.done = []
        self.done_time = {}
        self.ready_prob = 1.0
        self.cap_events = []
        self.ctx_seq = {}
        self.load_time = {}
        self.topup = {}  # seq: nodes served

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.dispatch_engine_load_valid.value = 0
        dut.dispatch_engine_load.value = 0
        dut.ingest_cap_valid.value = 0
        dut.ingest_cap.value = 0
        dut.ingest_now.value = 0
        dut.llr_engine_ready.value = 0
        dut.dispatch_engine_topup_valid.value = 0
        dut.dispatch_engine_topup_nodes.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._clock_time())
        cocotb.start_soon(self._monitor())

    async def _clock_time(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.now = (self.now + 1) & TIME_MASK
            self.dut.ingest_now.value = self.now

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = self.rnd.random() < self.ready_prob
            dut.llr_engine_ready.value = int(ready)
            if ready and int(dut.engine_llr_valid.value):
                rec = unpack("eng_done_t", int(dut.engine_llr_done.value))
                self.done.append(rec)
                self.done_time[rec["tag"]["seq"]] = self.now

    async def drive(self, cases, max_gap=6):
        dut = self.dut
        for case in cases:
            gap = self.rnd.randint(0, max_gap)
            for _ in range(gap):
                await FallingEdge(dut.clk)
                dut.dispatch_engine_load_valid.value = 0
            while True:
                await FallingEdge(dut.clk)
                if int(dut.engine_dispatch_ready.value):
                    break
                dut.dispatch_engine_load_valid.value = 0
            if case.finish_by == 0:
                case.arrival = self.now
                case.finish_by = (self.now + (1 << 22)) & TIME_MASK
            self.sent[case.seq] = case
            self.ctx_seq[int(dut.load_ctx.value)] = case.seq
            self.load_time[case.seq] = self.now
            dut.dispatch_engine_load.value = load_bits(case)
            dut.dispatch_engine_load_valid.value = 1
        await FallingEdge(dut.clk)
        dut.dispatch_engine_load_valid.value = 0

    async def wait_all(self, count, limit=400000):
        for _ in range(limit):
            if len(self.done) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"only {len(self.done)} of {count} completions")


def check(rec, case, allow_cut=False, topup=0):
    grant = case.grant + topup
    tag = f"{case.name} seq {case.seq} L{case.layers} Qm{case.qm} mode{case.radius_mode} g{grant}"
    nodes = rec["nodes"]
    if rec["cut"]:
        assert allow_cut, f"{tag}: unexpected cut"
        res = expected(case, nodes)
    else:
        res = expected(case, grant=grant)
        assert nodes == res.nodes, f"{tag}: nodes {nodes}, model {res.nodes}"
        want = {"done": res.ending == "done", "exh": res.ending == "grant",
                "nlim": res.ending == "nlim",
                "capl": res.ending == "grant" and grant == case.cap}
        for flag, value in want.items():
            assert rec[flag] == int(value), f"{tag}: {flag} {rec[flag]}, model ending {res.ending}"
    assert nodes <= grant, f"{tag}: nodes {nodes} above grant"
    assert rec["d_ml"] == res.d_ml, f"{tag}: d_ml {rec['d_ml']}, model {res.d_ml}"
    bits = sum(b << i for i, b in enumerate(res.ml_bits))
    assert rec["ml_bits"] == bits, f"{tag}: ml_bits {rec['ml_bits']:#x}, model {bits:#x}"
    lam = list(res.lam) + [hm.DMAX] * (32 - len(res.lam))
    assert rec["lam"] == lam, f"{tag}: lam {rec['lam']}, model {lam}"
    assert rec["tag"]["seq"] == case.seq & 0xFFFF
    assert rec["grant"] == grant, f"{tag}: grant {rec['grant']}, {case.grant} with {topup} topped up"
    assert rec["rclip"] == case.rot.rclip and rec["invn"] == case.rot.invn
    assert rec["lsh"] == case.rot.lsh
    assert rec["order"][:case.layers] == case.qr.order
    zdiag = sum(1 << k for k in range(case.layers) if case.qr.zdiag[k])
    assert rec["zdiag"] == zdiag
    return res


def score(bench, allow_cut=False):
    seen = set()
    for rec in bench.done:
        seq = rec["tag"]["seq"]
        assert seq in bench.sent, f"completion for unknown seq {seq}"
        assert seq not in seen, f"seq {seq} completed twice"
        seen.add(seq)
        check(rec, bench.sent[seq], allow_cut, bench.topup.get(seq, 0))
    assert seen == set(bench.sent), f"missing {set(bench.sent) - seen}"


def small_unlimited(case, limit=2500):
    return hm.search(case.qr, case.rot, case.qm, case.radius_mode).nodes <= limit


async def run_cases(dut, cases, ready_prob=1.0, max_gap=6, allow_cut=False):
    bench = Bench(dut, 7)
    bench.ready_prob = ready_prob
    await bench.start()
    await bench.drive(cases, max_gap)
    await bench.wait_all(len(cases))
    await ClockCycles(dut.clk, 20)
    assert len(bench.done) == len(cases)
    score(bench, allow_cut)
    return bench


@cocotb.test()
async def first_leaf_only(dut):
    """A grant of L nodes ends after the first leaf."""
    rng = np.random.default_rng(11)
    cases = []
    for seq, (layers, qm) in enumerate([(1, 2), (2, 4), (3, 6), (4, 8)]):
        cases.append(make_case(rng, seq, layers, qm, grant=layers, cap=layers, name="first"))
    await run_cases(dut, cases)


@cocotb.test()
async def budgeted_mix(dut):
    """Every layer count and modulation, both radius modes, small and large grants."""
    rng = np.random.default_rng(21)
    rnd = random.Random(21)
    cases = []
    seq = 0
    for layers in (1, 2, 3, 4):
        for qm in (2, 4, 6, 8):
            for radius_mode in (0, 1):
                grant = rnd.choice([layers, layers + 1, layers + 5, 20, 64, 200])
                grant = max(grant, layers)
                snr = rnd.choice([5.0, 12.0, 20.0, 30.0])
                cap = grant if rnd.random() < 0.5 else 512
                cases.append(make_case(rng, seq, layers, qm, radius_mode, snr, grant=grant, cap=cap,
                                       name="budget"))
                seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def unlimited_search(dut):
    """Complete trees in unlimited mode, checked node for node."""
    rng = np.random.default_rng(31)
    rnd = random.Random(31)
    cases = []
    seq = 0
    while len(cases) < 24:
        layers = rnd.choice([1, 2, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        radius_mode = rnd.choice([0, 1])
        case = make_case(rng, seq, layers, qm, radius_mode, rnd.choice([10.0, 20.0, 30.0]),
                         name="unlimited")
        if small_unlimited(case):
            cases.append(case)
            seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def zero_diagonal_and_ties(dut):
    """A rank-deficient channel, a zero received vector and a symmetric channel."""
    rng = np.random.default_rng(41)
    cases = []
    seq = 0
    for layers, qm in [(2, 4), (3, 2), (4, 4), (2, 8)]:
        H = random_channel(rng, layers, qm)
        for a in range(4):
            H[a][1] = (0, 0)
        for radius_mode in (0, 1):
            for grant in (None, 40):
                case = make_case(rng, seq, layers, qm, radius_mode, 20.0, grant=grant, H=H,
                                 name="zdiag")
                if grant is None and not small_unlimited(case):
                    continue
                assert any(case.qr.zdiag)
                cases.append(case)
                seq += 1
    for layers, qm in [(1, 4), (2, 2), (2, 6), (4, 2), (3, 8)]:
        H = random_channel(rng, layers, qm)
        y = [(0, 0)] * 4
        for grant in (None, 30):
            case = make_case(rng, seq, layers, qm, 0, 20.0, grant=grant, H=H, y=y, name="tie")
            if grant is None and not small_unlimited(case):
                continue
            cases.append(case)
            seq += 1
    # Symmetric channel: two layers seen identically on every antenna but one
    for qm in (2, 4, 8):
        H = [[(1000, 0), (1000, 0)], [(0, 1000), (0, -1000)], [(500, 500), (500, 500)],
             [(0, 0), (0, 0)]]
        y = [(0, 0)] * 4
        for grant in (None, 25):
            case = make_case(rng, seq, 2, qm, 1, 20.0, grant=grant, H=H, y=y, name="symmetric")
            if grant is None and not small_unlimited(case):
                continue
            cases.append(case)
            seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def completion_backpressure(dut):
    """Random completion stalls with back-to-back loads."""
    rng = np.random.default_rng(51)
    rnd = random.Random(51)
    cases = []
    for seq in range(40):
        layers = rnd.choice([1, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        grant = rnd.choice([layers, 8, 16, 32])
        grant = max(grant, layers)
        cases.append(make_case(rng, seq, layers, qm, rnd.choice([0, 1]), 15.0, grant=grant,
                               name="stall"))
    await run_cases(dut, cases, ready_prob=0.3, max_gap=1)


@cocotb.test()
async def finish_by_cut(dut):
    """An RE past its finish-by time ends cut with the state of the nodes it counted."""
    bench = Bench(dut, 61)
    await bench.start()
    rng = np.random.default_rng(61)
    cases = []
    for seq, (layers, qm) in enumerate([(4, 8), (4, 6), (3, 8), (4, 4)]):
        case = make_case(rng, seq, layers, qm, 0, 5.0, grant=400, cap=512, name="cut")
        case.arrival = 0
        case.finish_by = 150 + 40 * seq
        cases.append(case)
    await bench.drive(cases, max_gap=0)
    await bench.wait_all(len(cases))
    score(bench, allow_cut=True)
    cut = [rec for rec in bench.done if rec["cut"]]
    assert len(cut) == len(cases), "every RE should be cut"
    for rec in cut:
        case = bench.sent[rec["tag"]["seq"]]
        assert rec["nodes"] < 400 and not rec["exh"] and not rec["done"]
        # The cut turn starts at or after the finish-by time and the
        # completion leaves within a few turns of it.
        ended = bench.done_time[rec["tag"]["seq"]]
        assert case.finish_by <= ended <= case.finish_by + 24, (case.finish_by, ended)


@cocotb.test()
async def cap_broadcast(dut):
    """A lower broadcast cap moves the finish-by time of live REs forward."""
    bench = Bench(dut, 71)
    await bench.start()
    rng = np.random.default_rng(71)
    cases = []
    for seq in range(4):
        case = make_case(rng, seq, 4, 8, 0, 5.0, grant=500, cap=512, name="bcast")
        cases.append(case)
    await bench.drive(cases, max_gap=0)
    await ClockCycles(dut.clk, 40)
    await FallingEdge(dut.clk)
    dut.ingest_cap_valid.value = 1
    dut.ingest_cap.value = 8
    await FallingEdge(dut.clk)
    dut.ingest_cap_valid.value = 0
    await bench.wait_all(len(cases))
    score(bench, allow_cut=True)
    for rec in bench.done:
        assert rec["cut"], "broadcast cap 8 should cut every RE"
        case = bench.sent[rec["tag"]["seq"]]
        limit = case.arrival + 4 * 8 + 128
        ended = bench.done_time[rec["tag"]["seq"]]
        assert rec["nodes"] < 500
        assert limit <= ended <= limit + 24, (limit, ended)


class Responder:
    """Serves top-up requests after a random delay with a random amount from a small pool."""

    def __init__(self, bench, delay=(0, 40), refill=0.01):
        self.bench = bench
        self.rnd = bench.rnd
        self.delay = delay
        self.refill = refill
        self.pool = 32
        self.wait = None
        self.asked = set()
        self.asking = {}  # time: seq asking
        self.served = self.empty_waits = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        bench = self.bench
        dut = bench.dut
        while True:
            await FallingEdge(dut.clk)
            dut.dispatch_engine_topup_valid.value = 0
            if self.rnd.random() < self.refill:
                self.pool = min(200, self.pool + self.rnd.randint(0, 64))
            if not int(dut.engine_dispatch_topup_req.value):
                self.wait = None
                continue
            need = int(dut.engine_dispatch_topup_need.value)
            seq = bench.ctx_seq[int(dut.topup_ctx_q.value)]
            self.asked.add(seq)
            self.asking[bench.now] = seq
            if self.wait is None:
                self.wait = self.rnd.randint(*self.delay)
            if self.wait > 0:
                self.wait -= 1
                continue
            if self.pool == 0:
                self.empty_waits += 1
                continue
            nodes = min(self.pool, self.rnd.randint(1, need))
            self.pool -= nodes
            bench.topup[seq] = bench.topup.get(seq, 0) + nodes
            self.served += 1
            self.wait = None
            dut.dispatch_engine_topup_valid.value = 1
            dut.dispatch_engine_topup_nodes.value = nodes


@cocotb.test()
async def topups(dut):
    """Top-ups served late, short or never, each RE replayed by the model with its final grant."""
    bench = Bench(dut, 81)
    await bench.start()
    responder = Responder(bench)
    rng = np.random.default_rng(81)
    rnd = random.Random(81)
    cases = []
    for seq in range(60):
        layers = rnd.choice([2, 3, 4, 4])
        qm = rnd.choice([4, 6, 8])
        avg = rnd.randint(layers, 40)
        cap = rnd.choice([avg, avg + rnd.randint(1, 40), 300])
        snr = rnd.choice([5.0, 10.0, 15.0, 30.0])
        case = make_case(rng, seq, layers, qm, rnd.choice([0, 1]), snr, grant=avg, cap=cap, name="topup")
        case.avg = avg
        cases.append(case)
    await bench.drive(cases, max_gap=20)
    await bench.wait_all(len(cases))
    await ClockCycles(dut.clk, 20)
    score(bench)
    done = {rec["tag"]["seq"]: rec for rec in bench.done}
    topped = [seq for seq in bench.topup if done[seq]["grant"] > bench.sent[seq].grant]
    unserved = [seq for seq in responder.asked if seq not in bench.topup and done[seq]["exh"]]
    at_cap = [seq for seq in topped if done[seq]["capl"]]
    dut._log.info(f"{responder.served} top-ups to {len(topped)} REs, {len(at_cap)} of them reached the cap, "
                  f"{len(unserved)} REs ended before a top-up, {responder.empty_waits} cycles on an empty pool")
    assert topped and at_cap and unserved and responder.empty_waits
    assert sum(bench.topup.values()) == sum(rec["grant"] - bench.sent[seq].grant for seq, rec in done.items())
    # An RE that spent its grant below the cap without asking found the one request of its engine
    # held by other REs over its last turns, apart from the single idle cycle after a service
    for seq, case in bench.sent.items():
        rec = done[seq]
        if seq in responder.asked or rec["grant"] == case.cap or not rec["exh"]:
            continue
        end = bench.done_time[seq] - 6
        begin = max(bench.load_time[seq] + 4, end - 22)
        idle = [t for t in range(begin, end) if t not in responder.asking]
        pairs = [t for t in idle if t + 1 in idle]
        assert not pairs, f"seq {seq}: request idle at {pairs[0]} while its grant ran out"
