"""Unit tests of the search engine against the bit-true model."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import engine_stim as stim
import hsd_model as hm
from engine_stim import TIME_MASK, completion_lam, expected, load_bits, make_case
from hsd_channel import random_channel, random_re
import hsd_pack as hp
from hsd_pack import unpack

PERIOD_NS = 2.604
READY_WAIT_LIMIT = 4 * hm.NODE_LIMIT + 4096  # longest RE a context can hold, in cycles
FLAGS = ("done", "exh", "capl", "cut", "nlim", "tail")
TURN_CYCLES = 4  # one turn of a context every four cycles
# Stage 1 holds context c in the cycles numbered c modulo 4 from the first cycle
# out of reset (architecture note, Data path)
ROTATION_PHASE = 0
FINISH_MARGIN = 120  # K of the finish-by time
TOPUP_LIMIT = 32  # nodes of one top-up at most
AGE_MOD = 1 << hp.param("AGE_W")
SEQ_HALF = 1 << 15


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rnd = random.Random(seed)
        self.rng = np.random.default_rng(seed)
        self.now = 0
        self.sent = {}
        self.done = []
        self.done_time = {}
        self.ready_prob = 1.0  # chance of a grant to a valid offer
        self.held = set()  # seq of every completion record written and not yet granted
        self.granted = None  # seq expected on the port in this cycle
        self.order_errors = []
        self.grant_runs = 0  # grants in the cycle after a read-out, two grants running
        self.cap_events = []
        self.ctx_seq = {}
        self.load_time = {}
        self.finish_by = {}  # seq: finish-by time in force, after cap broadcasts
        self.load_ctx = {}  # seq: context that took the load
        self.rotation_origin = 0  # time at the falling edge that ended the last reset
        self.topup = {}  # seq: nodes served
        self.served = {}  # seq: (time, nodes) of every top-up served

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.dispatch_engine_load_valid.value = 0
        dut.dispatch_engine_load.value = 0
        dut.ingest_cap_valid.value = 0
        dut.ingest_cap.value = 0
        dut.ingest_now.value = 0
        dut.ingest_now_step.value = 1
        dut.llr_engine_grant.value = 0
        dut.dispatch_engine_topup_valid.value = 0
        dut.dispatch_engine_topup_nodes.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._clock_time())
        cocotb.start_soon(self._monitor())

    async def _clock_time(self):
        # The time base shares the engine's reset, as in the block
        while True:
            await RisingEdge(self.dut.clk)
            self.now = (self.now + 1) & TIME_MASK if int(self.dut.rst_n.value) else 0
            self.dut.ingest_now.value = self.now

    async def _monitor(self):
        """Grants the engine's offer at random, never in two cycles in a row, and checks that each
        grant reads the oldest record written before its cycle."""
        dut = self.dut
        granted_before = False
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.held.clear()
                self.granted = None
                granted_before = False
                dut.llr_engine_grant.value = 0
                continue
            granted_before_last = granted_before
            granted_before = self.granted is not None
            if granted_before:
                rec = unpack("eng_done_t", int(dut.engine_llr_done.value))
                seq = rec["tag"]["seq"]
                if seq != self.granted:
                    self.order_errors.append(f"seq {seq} read out where the oldest held was seq {self.granted}")
                self.done.append(rec)
                self.done_time[seq] = self.now
                self.granted = None
            grant = (not granted_before and int(dut.engine_llr_valid.value)
                     and self.rnd.random() < self.ready_prob)
            dut.llr_engine_grant.value = int(grant)
            if grant:
                self.grant_runs += granted_before_last
                age = int(dut.engine_llr_age.value)
                if not self.held:
                    self.order_errors.append("an offer with no record held")
                else:
                    center = next(iter(self.held))
                    self.granted = min(self.held, key=lambda seq: (seq - center + SEQ_HALF) % (2 * SEQ_HALF))
                    self.held.discard(self.granted)
                    if age != self.granted % AGE_MOD:
                        self.order_errors.append(f"offered age {age} for seq {self.granted}")
            # A record written in this cycle is held from the next one on
            if int(dut.u_done.write.value):
                self.held.add(unpack("eng_done_t", int(dut.u_done.engine_done_record.value))["tag"]["seq"])

    async def drive(self, cases, max_gap=6):
        dut = self.dut
        for case in cases:
            gap = self.rnd.randint(0, max_gap)
            for _ in range(gap):
                await FallingEdge(dut.clk)
                dut.dispatch_engine_load_valid.value = 0
            for _ in range(READY_WAIT_LIMIT):
                await FallingEdge(dut.clk)
                if int(dut.engine_dispatch_ready.value):
                    break
                dut.dispatch_engine_load_valid.value = 0
            else:
                raise AssertionError(f"no free context within {READY_WAIT_LIMIT} cycles")
            if case.finish_by == 0:
                case.arrival = self.now
                case.finish_by = (self.now + (1 << 22)) & TIME_MASK
            self.sent[case.seq] = case
            self.ctx_seq[int(dut.load_ctx.value)] = case.seq
            self.load_time[case.seq] = self.now
            self.finish_by[case.seq] = case.finish_by
            self.load_ctx[case.seq] = int(dut.load_ctx.value)
            dut.dispatch_engine_load.value = load_bits(case)
            dut.dispatch_engine_load_valid.value = 1
        await FallingEdge(dut.clk)
        dut.dispatch_engine_load_valid.value = 0

    async def broadcast_cap(self, cap):
        """Offers one cap broadcast from the current falling edge, and lowers the finish-by time
        of every RE in flight to its arrival plus 4 cap plus the margin where that is earlier."""
        dut = self.dut
        dut.ingest_cap_valid.value = 1
        dut.ingest_cap.value = cap
        finished = {rec["tag"]["seq"] for rec in self.done}
        for seq, case in self.sent.items():
            if seq in finished or case.unlimited:
                continue
            load = self.load_time[seq]
            lowered = (case.arrival + TURN_CYCLES * cap + FINISH_MARGIN) & TIME_MASK
            if since(load, lowered) < since(load, self.finish_by[seq]):
                self.finish_by[seq] = lowered
        await FallingEdge(dut.clk)
        dut.ingest_cap_valid.value = 0

    async def wait_all(self, count, limit=400000):
        for _ in range(limit):
            if len(self.done) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"only {len(self.done)} of {count} completions")


# TURN TIMING
# The contexts take turns in a fixed rotation from reset, context c in the
# cycles whose time since the end of reset is c + ROTATION_PHASE modulo 4. The
# time base counts every cycle here and restarts at 0 with a reset. A load is
# taken at the clock edge that ends its load cycle, and the context's first
# turn after that cycle starts the RE. Its first L - 1 turns set up the levels
# of the first descent and count no nodes, the count starting at L - 1, and
# every later turn counts one node. The first turn that starts at or after the
# finish-by time is the cut.

def since(start, end):
    """Cycles from start to end on the wrapping time base, negative when end is past."""
    span = (end - start) & TIME_MASK
    return span - (TIME_MASK + 1) if span > TIME_MASK >> 1 else span


def first_turn(bench, seq):
    """Start of the first turn of an RE, the first of its context's turns after the load cycle."""
    load = bench.load_time[seq]
    phase = bench.rotation_origin + ROTATION_PHASE + bench.load_ctx[seq]
    return load + 1 + (phase - load - 1) % TURN_CYCLES


def extra_setup(case):
    """Set-up turns past L - 1: a soft RE of two or more layers also sets up level 1 before its first leaf."""
    return int(case.soft and case.layers >= 2)


def turn_start(bench, seq, nodes):
    """Start of the turn that counts the given node, the set-up turns standing for the first L - 1."""
    return first_turn(bench, seq) + TURN_CYCLES * (nodes - 1 + extra_setup(bench.sent[seq]))


def nodes_at_cut(bench, seq, finish_by=None):
    """Node count of an RE cut at its finish-by time, from its load cycle and context."""
    layers = bench.sent[seq].layers
    finish = bench.finish_by[seq] if finish_by is None else finish_by
    first_node_turn = first_turn(bench, seq) + TURN_CYCLES * (layers - 1 + extra_setup(bench.sent[seq]))
    node_turns = max(0, -(-since(first_node_turn, finish) // TURN_CYCLES))
    return layers - 1 + node_turns


def timing_differences(rec, bench, seq):
    """Node count of a budgeted RE against the turns its finish-by time leaves."""
    case = bench.sent[seq]
    if case.unlimited or seq not in bench.finish_by:
        return []
    turns = nodes_at_cut(bench, seq)
    if rec["cut"]:
        if turns < case.layers + 1:
            return [("finish-by time", turns, f"at least {case.layers + 1} turns for a test of the cut")]
        if rec["nodes"] != turns:
            return [("nodes at the cut", rec["nodes"], turns)]
    elif rec["nodes"] > turns:
        return [("nodes past the finish-by time", rec["nodes"], turns)]
    return []


# COMPARISON WITH THE MODEL

def differences(rec, case, topup=0, served=None):
    """Fields of one completion that differ from the model, first one first. The
    grant of the last turn is replayed, and the grant held counts every top-up."""
    grant = case.grant + topup
    held = case.grant + (topup if served is None else served)
    nodes = rec["nodes"]
    out = []
    if rec["held"] != held:
        out.append(("held", rec["held"], held))
    if rec["cut"]:
        # The model replays a cut RE from the engine's node count
        if nodes < case.layers:
            return [("nodes", nodes, f"at least {case.layers} for a cut")]
        res = expected(case, nodes=nodes)
        if res.ending == "done":
            out.append(("cut", 1, f"tree exhausted at {res.nodes} nodes"))
        want = {"done": 0, "exh": 0, "capl": 0, "cut": 1, "nlim": 0}
    else:
        res = expected(case, grant=grant)
        if nodes != res.nodes:
            out.append(("nodes", nodes, res.nodes))
        want = {"done": int(res.ending == "done"), "exh": int(res.ending == "grant"),
                "capl": int(res.ending == "grant" and grant == case.cap), "cut": 0,
                "nlim": int(res.ending == "nlim")}
    want["tail"] = hm.tail_status(nodes, stim.average_budget(case), case.unlimited)
    for flag in FLAGS:
        if rec[flag] != want[flag]:
            out.append((flag, rec[flag], want[flag]))
    if rec["d_ml"] != res.d_ml:
        out.append(("d_ml", rec["d_ml"], res.d_ml))
    bits = sum(b << i for i, b in enumerate(res.ml_bits))
    if rec["ml_bits"] != bits:
        out.append(("ml_bits", hex(rec["ml_bits"]), hex(bits)))
    lam = completion_lam(case, res)
    if rec["lam"] != lam:
        b = next(i for i in range(len(lam)) if rec["lam"][i] != lam[i])
        out.append((f"lam[{b}]", rec["lam"][b], lam[b]))
    if nodes > grant:
        out.append(("nodes above grant", nodes, grant))
    if rec["grant"] != grant:
        out.append(("grant", rec["grant"], grant))
    for name, value in (("rclip", case.rot.rclip), ("invn", case.rot.invn), ("lsh", case.rot.lsh)):
        if rec[name] != value:
            out.append((name, rec[name], value))
    costs = (case.costs if case.soft else []) + [0] * (stim.MAX_BITS - (len(case.costs) if case.soft else 0))
    if rec["cost"] != costs:
        b = next(i for i in range(len(costs)) if rec["cost"][i] != costs[i])
        out.append((f"cost[{b}]", rec["cost"][b], costs[b]))
    prefer = sum(bit << b for b, bit in enumerate(case.prefer)) if case.soft else 0
    if rec["prefer"] != prefer:
        out.append(("prefer", hex(rec["prefer"]), hex(prefer)))
    if rec["order"][:case.layers] != case.qr.order:
        out.append(("order", rec["order"][:case.layers], case.qr.order))
    zdiag = sum(1 << k for k in range(case.layers) if case.qr.zdiag[k])
    if rec["zdiag"] != zdiag:
        out.append(("zdiag", rec["zdiag"], zdiag))
    return out


def last_turn_topup(bench, seq, nodes):
    """Top-up nodes in the grant of an RE's last turn. A top-up served in cycle u
    is in the grant of every turn that starts after u, and one served while the
    last turn is in flight goes back to the pool with the rest."""
    if seq not in bench.load_ctx:
        return bench.topup.get(seq, 0)
    last = turn_start(bench, seq, nodes)
    return sum(count for time, count in bench.served.get(seq, []) if since(time, last) > 0)


def describe(case, topup, diffs):
    field, seen, want = diffs[0]
    origin = case.origin or f"L{case.layers} Qm{case.qm} radius {case.radius_mode} grant {case.grant}"
    more = f" (+{len(diffs) - 1} more fields)" if len(diffs) > 1 else ""
    return (f"{case.name} seq {case.seq} [{origin}, top-up {topup}]: {field} seen {seen}, "
            f"model {want}{more}")


def score(bench, allow_cut=False):
    failures = []
    seen = set()
    for rec in bench.done:
        seq = rec["tag"]["seq"]
        if seq not in bench.sent:
            failures.append(f"completion for unknown seq {seq}")
            continue
        if seq in seen:
            failures.append(f"seq {seq} completed twice")
        seen.add(seq)
        case = bench.sent[seq]
        topup = last_turn_topup(bench, seq, rec["nodes"])
        if rec["cut"] and not allow_cut:
            failures.append(f"{case.name} seq {seq}: unexpected cut after {rec['nodes']} nodes")
            continue
        diffs = timing_differences(rec, bench, seq) + differences(rec, case, topup, bench.topup.get(seq, 0))
        if diffs:
            failures.append(describe(case, topup, diffs))
    for seq in sorted(set(bench.sent) - seen):
        failures.append(f"seq {seq} never completed")
    failures += bench.order_errors
    for line in failures:
        bench.dut._log.error(line)
    assert not failures, f"{len(failures)} of {len(bench.sent)} REs differ, first: {failures[0]}"


def small_unlimited(case, limit=2500):
    return stim.unlimited_count(case, limit=limit) is not None


async def run_cases(dut, cases, ready_prob=1.0, max_gap=6, allow_cut=False, seed=7):
    bench = Bench(dut, seed)
    bench.ready_prob = ready_prob
    await bench.start()
    await bench.drive(cases, max_gap)
    await bench.wait_all(len(cases))
    await ClockCycles(dut.clk, 20)
    score(bench, allow_cut)
    return bench


def directed(entries, first_seq=0):
    cases = [entry.case(first_seq + n) for n, entry in enumerate(entries)]
    lost = [f"{entry.name} ({case.origin}) no longer shows {entry.prop}"
            for entry, case in zip(entries, cases) if not stim.has_property(case, entry.prop)]
    return cases, lost


async def run_directed(dut, entries, **options):
    cases, lost = directed(entries)
    for line in lost:
        dut._log.error(line)
    await run_cases(dut, cases, **options)
    assert not lost, lost[0]


# TESTS

async def load_one(bench, case, cycles=64):
    """Offers one load from the current falling edge and holds it until the engine takes it."""
    dut = bench.dut
    if case.finish_by == 0:
        case.arrival = bench.now
        case.finish_by = (bench.now + (1 << 22)) & TIME_MASK
    dut.dispatch_engine_load.value = load_bits(case)
    dut.dispatch_engine_load_valid.value = 1
    for _ in range(cycles):
        if int(dut.engine_dispatch_ready.value):
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError(f"seq {case.seq} not taken within {cycles} cycles")
    bench.sent[case.seq] = case
    bench.load_time[case.seq] = bench.now
    bench.finish_by[case.seq] = case.finish_by
    bench.load_ctx[case.seq] = int(dut.load_ctx.value)
    bench.ctx_seq[bench.load_ctx[case.seq]] = case.seq
    await FallingEdge(dut.clk)
    dut.dispatch_engine_load_valid.value = 0


@cocotb.test()
async def reset_in_mid_search(dut):
    """Reset drops the REs in flight, and REs loaded from the first cycle after it are searched."""
    bench = Bench(dut, 21)
    await bench.start()
    rng = np.random.default_rng(21)
    dropped = [make_case(rng, seq, 4, 8, seq % 8, 0.0, grant=512, cap=512, name="dropped")
               for seq in range(4)]
    shapes = [(4, 8, 48), (2, 6, 24), (3, 4, 32), (1, 2, 8)]
    after = [make_case(rng, 4 + n, layers, qm, (2 * n + 1) % 8, 10.0, grant=grant, cap=grant,
                       name="after reset")
             for n, (layers, qm, grant) in enumerate(shapes)]

    await FallingEdge(dut.clk)
    for case in dropped:
        await load_one(bench, case)
    await ClockCycles(dut.clk, 60)
    await FallingEdge(dut.clk)
    assert not bench.done, "an RE of 512 nodes finished within 60 cycles"

    # Reset in mid-search
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    bench.sent = {}
    bench.done = []
    dut.rst_n.value = 1
    bench.rotation_origin = bench.now

    # The first load is offered in the first cycle after reset
    for case in after:
        await load_one(bench, case)
    await bench.wait_all(len(after), limit=2000)
    await ClockCycles(dut.clk, 100)
    score(bench)


@cocotb.test()
async def first_leaf_only(dut):
    """A grant of L nodes ends after the first leaf, under every radius code."""
    rng = np.random.default_rng(11)
    cases = []
    for seq in range(16):
        layers, qm = [(1, 2), (2, 4), (3, 6), (4, 8)][seq % 4]
        cases.append(make_case(rng, seq, layers, qm, seq % 8, grant=layers, cap=layers, name="first"))
    await run_cases(dut, cases)


@cocotb.test()
async def budgeted_mix(dut):
    """Every layer count, modulation and radius code, small and large grants."""
    rng = np.random.default_rng(21)
    rnd = random.Random(21)
    cases = []
    seq = 0
    for layers in (1, 2, 3, 4):
        for qm in (2, 4, 6, 8):
            for radius_mode in hm.RADIUS_CODES:
                grant = max(layers, rnd.choice([layers, layers + 1, layers + 5, 20, 64, 200]))
                snr = rnd.choice([5.0, 12.0, 20.0, 30.0])
                cap = grant if rnd.random() < 0.5 else 512
                cases.append(make_case(rng, seq, layers, qm, radius_mode, snr, grant=grant, cap=cap,
                                       name="budget"))
                seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def unlimited_search(dut):
    """Complete trees in unlimited mode under every radius code, checked node for node."""
    rng = np.random.default_rng(31)
    rnd = random.Random(31)
    cases = []
    seq = 0
    while len(cases) < 32:
        layers = rnd.choice([1, 2, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        case = make_case(rng, seq, layers, qm, seq % 8, rnd.choice([10.0, 20.0, 30.0]), name="unlimited")
        if small_unlimited(case):
            cases.append(case)
            seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def column_and_row_skipping(dut):
    """Selections that clear whole columns and rows and pass over their symbols."""
    await run_directed(dut, stim.SKIPPING)


@cocotb.test()
async def pruning_every_level(dut):
    """Four-layer REs with Skip and Up turns at every level."""
    await run_directed(dut, stim.PRUNING)


@cocotb.test()
async def distance_ties(dut):
    """Exact ties of sibling partial distances and of leaf distances with D, also on armed spheres."""
    await run_directed(dut, stim.TIES)


@cocotb.test()
async def zero_diagonal(dut):
    """Two equal channel columns, so every child of one level ties."""
    await run_directed(dut, stim.ZERO_DIAGONAL)


@cocotb.test()
async def radius_codes(dut):
    """Codes 0 to 7, each adaptive RE also run under the other schedule of its spheres."""
    cases, lost = stim_pairs(stim.RADIUS)
    for line in lost:
        dut._log.error(line)
    await run_cases(dut, cases)
    assert not lost, lost[0]


def stim_pairs(entries):
    # The kept REs under their own codes, then under the codes they are compared with
    cases, lost = directed(entries)
    runs = {(entry.shape, entry.seed, entry.layers, entry.qm, entry.snr_db, entry.radius_mode) for entry in entries}
    for entry in entries:
        if entry.radius_mode >= 2:
            twin_mode = stim.other_scheme(entry.radius_mode)
        else:
            twin_mode = 1 - entry.radius_mode
        key = (entry.shape, entry.seed, entry.layers, entry.qm, entry.snr_db, twin_mode)
        if key in runs:
            continue
        runs.add(key)
        twin = entry.case(len(cases))
        twin.radius_mode = twin_mode
        twin.name = f"{entry.name}_as_{twin_mode}"
        twin.origin += f", run as radius {twin_mode}"
        cases.append(twin)
    return cases, lost


@cocotb.test()
async def largest_and_smallest(dut):
    """Four-layer 256-QAM trees and one-layer QPSK."""
    await run_directed(dut, stim.EXTREMES)


@cocotb.test()
async def full_scale_channel(dut):
    """256-QAM on full-scale orthogonal columns, where r is above 2^17 and 13 r and 15 r need 22 bits."""
    await run_directed(dut, stim.FULL_SCALE)


@cocotb.test()
async def cap_in_mid_search(dut):
    """Grants equal to the cap and below the whole tree end with the cap flag."""
    cases, lost = directed(stim.CAPPED)
    bench = await run_cases(dut, cases)
    capped = [rec for rec in bench.done if rec["capl"] and rec["exh"]]
    assert not lost, lost[0]
    assert len(capped) == len(cases), f"{len(capped)} of {len(cases)} REs ended at the cap"


@cocotb.test()
async def finish_by_cut(dut):
    """An RE past its finish-by time ends cut with the turns started before it, and the model replays it."""
    bench = Bench(dut, 61)
    await bench.start()
    cases, lost = directed(stim.FINISH_BY)
    for seq, case in enumerate(cases):
        case.arrival = 0
        case.finish_by = 150 + 40 * seq
    await bench.drive(cases, max_gap=0)

    # A second round loaded in mid-search of the first, at every turn phase
    later = [entry.case(len(cases) + n) for n, entry in enumerate(stim.FINISH_BY * 2)]
    for n, case in enumerate(later):
        case.arrival = 0
        case.finish_by = 500 + 37 * n
    await bench.drive(later, max_gap=6)
    cases += later
    await bench.wait_all(len(cases))
    score(bench, allow_cut=True)
    assert not lost, lost[0]
    cut = [rec for rec in bench.done if rec["cut"]]
    assert len(cut) == len(cases), "every RE should be cut"
    for rec in cut:
        seq = rec["tag"]["seq"]
        case = bench.sent[seq]
        turns = nodes_at_cut(bench, seq)
        assert rec["nodes"] == turns, f"seq {seq}: {rec['nodes']} nodes at the cut, {turns} turns before it"
        assert case.layers < rec["nodes"] < case.grant
        # The cut turn starts at or after the finish-by time and the
        # completion leaves within a few turns of it.
        ended = bench.done_time[rec["tag"]["seq"]]
        assert case.finish_by <= ended <= case.finish_by + 24, (case.finish_by, ended)


@cocotb.test()
async def finish_by_cut_after_reset(dut):
    """After a reset in mid-search the rotation starts again, and cut REs end on its turns."""
    bench = Bench(dut, 63)
    await bench.start()
    rng = np.random.default_rng(63)
    seq = 0
    for hold in range(3):
        dropped = [make_case(rng, seq + n, 4, 8, 0, 0.0, grant=512, cap=512, name="dropped") for n in range(2)]
        seq += 2
        await FallingEdge(dut.clk)
        for case in dropped:
            await load_one(bench, case)
        await ClockCycles(dut.clk, 7 + hold)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2 + hold)
        await FallingEdge(dut.clk)
        bench.sent = {}
        bench.done = []
        dut.rst_n.value = 1
        bench.rotation_origin = bench.now

        cases, lost = directed(stim.FINISH_BY)
        for n, case in enumerate(cases):
            case.seq = seq
            seq += 1
            case.arrival = 0
            case.finish_by = (bench.now + 150 + 37 * n) & TIME_MASK
        for case in cases:
            await load_one(bench, case)
        await bench.wait_all(len(cases), limit=4000)
        score(bench, allow_cut=True)
        assert not lost, lost[0]
        assert all(rec["cut"] for rec in bench.done), "every RE should be cut"


@cocotb.test()
async def cap_broadcast(dut):
    """A lower broadcast cap moves the finish-by time of live REs forward."""
    bench = Bench(dut, 71)
    await bench.start()
    rng = np.random.default_rng(71)
    cases = []
    for seq in range(4):
        case = make_case(rng, seq, 4, 8, (0, 2, 5, 7)[seq], 5.0, grant=500, cap=512, name="bcast")
        cases.append(case)
    await bench.drive(cases, max_gap=0)
    await ClockCycles(dut.clk, 40)
    await FallingEdge(dut.clk)
    await bench.broadcast_cap(8)
    await bench.wait_all(len(cases))
    score(bench, allow_cut=True)
    for rec in bench.done:
        seq = rec["tag"]["seq"]
        assert rec["cut"], "broadcast cap 8 should cut every RE"
        case = bench.sent[seq]
        limit = case.arrival + TURN_CYCLES * 8 + FINISH_MARGIN
        turns = nodes_at_cut(bench, seq, limit)
        ended = bench.done_time[seq]
        assert rec["nodes"] == turns, f"seq {seq}: {rec['nodes']} nodes at the cut, {turns} turns before it"
        assert limit <= ended <= limit + 24, (limit, ended)


@cocotb.test()
async def four_contexts_busy(dut):
    """Four REs of different configurations searched at once, under completion stalls."""
    bench = Bench(dut, 91)
    bench.ready_prob = 0.4
    await bench.start()
    cases, lost = directed(stim.BUSY)
    rounds = [cases[n:n + 4] for n in range(0, len(cases), 4)]
    overlapped = 0
    for group in rounds:
        await bench.drive(group, max_gap=0)
        await bench.wait_all(len(bench.sent))
        last_load = max(bench.load_time[case.seq] for case in group)
        first_done = min(bench.done_time[case.seq] for case in group)
        overlapped += last_load < first_done
    await ClockCycles(dut.clk, 20)
    score(bench)
    assert not lost, lost[0]
    assert overlapped == len(rounds), f"{overlapped} of {len(rounds)} rounds had four REs in flight"


@cocotb.test()
async def completion_backpressure(dut):
    """Random completion stalls with back-to-back loads."""
    rng = np.random.default_rng(51)
    rnd = random.Random(51)
    cases = []
    for seq in range(48):
        layers = rnd.choice([1, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        grant = max(layers, rnd.choice([layers, 8, 16, 32]))
        cases.append(make_case(rng, seq, layers, qm, seq % 8, 15.0, grant=grant, name="stall"))
    bench = await run_cases(dut, cases, ready_prob=0.3, max_gap=1)
    dut._log.info(f"{bench.grant_runs} grants in the cycle after a read-out")
    assert bench.grant_runs, "the engine was never granted in two grants running"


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
        self.needs = []  # (seq, need, grant held) at every serve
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
            self.needs.append((seq, need, bench.sent[seq].grant + bench.topup.get(seq, 0)))
            nodes = min(self.pool, self.rnd.randint(1, need))
            self.pool -= nodes
            bench.topup[seq] = bench.topup.get(seq, 0) + nodes
            bench.served.setdefault(seq, []).append((bench.now, nodes))
            self.served += 1
            self.wait = None
            dut.dispatch_engine_topup_valid.value = 1
            dut.dispatch_engine_topup_nodes.value = nodes


@cocotb.test()
async def topups(dut):
    """Top-ups served late, short or never, each RE replayed by the model with its final grant."""
    bench = Bench(dut, 81)
    await bench.start()
    responder = Responder(bench, refill=0.004)
    rng = np.random.default_rng(81)
    rnd = random.Random(81)
    cases = []
    for seq in range(60):
        layers = rnd.choice([2, 3, 4, 4])
        qm = rnd.choice([4, 6, 8])
        avg = rnd.randint(layers, 40)
        cap = rnd.choice([avg, avg + rnd.randint(1, 40), 300])
        snr = rnd.choice([5.0, 10.0, 15.0, 30.0])
        case = make_case(rng, seq, layers, qm, rnd.choice(hm.RADIUS_CODES), snr, grant=avg, cap=cap,
                         name="topup")
        case.avg = avg
        cases.append(case)
    await bench.drive(cases, max_gap=20)
    await bench.wait_all(len(cases))
    await ClockCycles(dut.clk, 20)
    score(bench)
    done = {rec["tag"]["seq"]: rec for rec in bench.done}
    topped = [seq for seq in bench.topup if done[seq]["held"] > bench.sent[seq].grant]
    unserved = [seq for seq in responder.asked if seq not in bench.topup and done[seq]["exh"]]
    at_cap = [seq for seq in topped if done[seq]["capl"]]
    dut._log.info(f"{responder.served} top-ups to {len(topped)} REs, {len(at_cap)} of them reached the cap, "
                  f"{len(unserved)} REs ended before a top-up, {responder.empty_waits} cycles on an empty pool")
    assert topped and at_cap and unserved and responder.empty_waits
    assert sum(bench.topup.values()) == sum(rec["held"] - bench.sent[seq].grant for seq, rec in done.items())

    in_last_turn = sum(last_turn_topup(bench, seq, done[seq]["nodes"]) < count for seq, count in bench.topup.items())
    dut._log.info(f"{in_last_turn} REs were served a top-up in their last turn")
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


@cocotb.test()
async def tail_switch(dut):
    """The tail starts at node A + 1 under every radius code, also right after the first leaf (A = L)."""
    rng = np.random.default_rng(43)
    rnd = random.Random(43)
    cases = []
    for radius_mode in hm.RADIUS_CODES:
        for layers, qm in ((2, 4), (3, 6), (4, 8), (4, 4)):
            for avg in (layers, layers + rnd.randint(2, 12)):
                case = make_case(rng, len(cases), layers, qm, radius_mode, rnd.choice([5.0, 10.0, 15.0]),
                                 grant=avg + rnd.randint(20, 60), cap=512, name="switch")
                case.avg = avg
                cases.append(case)
    bench = await run_cases(dut, cases)
    done = {rec["tag"]["seq"]: rec for rec in bench.done}
    for radius_mode in hm.RADIUS_CODES:
        tails = [case for case in cases if case.radius_mode == radius_mode and done[case.seq]["tail"]]
        assert any(case.avg == case.layers for case in tails), f"radius {radius_mode}: no tail from A = L"
        assert any(case.avg > case.layers for case in tails), f"radius {radius_mode}: no tail from A > L"


@cocotb.test()
async def tail_switch_with_topup(dut):
    """REs loaded a little above A switch to their tail while a top-up asked for before the switch is in flight."""
    bench = Bench(dut, 47)
    await bench.start()
    responder = Responder(bench, delay=(24, 30), refill=0.02)
    rng = np.random.default_rng(47)
    rnd = random.Random(47)
    cases = []
    for seq in range(32):
        layers = rnd.choice([2, 3, 4])
        avg = rnd.randint(layers + 2, 30)
        case = make_case(rng, seq, layers, rnd.choice([4, 6, 8]), rnd.choice(hm.RADIUS_CODES),
                         rnd.choice([5.0, 10.0]), grant=avg + 2, cap=avg + 40, name="switch_topup")
        case.avg = avg
        cases.append(case)
    await bench.drive(cases, max_gap=30)
    await bench.wait_all(len(cases))
    await ClockCycles(dut.clk, 20)
    score(bench)

    # Asked before the turn that switches the RE to its tail, served after its start
    done = {rec["tag"]["seq"]: rec for rec in bench.done}
    asked = {}
    for time, seq in responder.asking.items():
        asked[seq] = min(asked.get(seq, time), time)
    in_flight = 0
    for seq, served in bench.served.items():
        if not done[seq]["tail"] or seq not in asked:
            continue
        switch = turn_start(bench, seq, stim.average_budget(bench.sent[seq]) + 1)
        in_flight += since(asked[seq], switch) > 0 and since(switch, served[0][0]) >= 0
    dut._log.info(f"{in_flight} REs switched to their tail with a top-up in flight")
    assert in_flight, "no RE switched to its tail with a top-up in flight"


@cocotb.test()
async def tail_after_first_leaf(dut):
    """REs with A = L enter their tail right after the first leaf when a top-up comes in time."""
    bench = Bench(dut, 85)
    await bench.start()
    Responder(bench, delay=(0, 12), refill=0.05)
    rng = np.random.default_rng(85)
    rnd = random.Random(85)
    cases = []
    for seq in range(24):
        layers = rnd.choice([2, 3, 4])
        qm = rnd.choice([4, 6, 8])
        cap = rnd.choice([layers + 8, 64, 300])
        snr = rnd.choice([5.0, 10.0, 20.0])
        case = make_case(rng, seq, layers, qm, rnd.choice(hm.RADIUS_CODES), snr, grant=layers, cap=cap,
                         name="first_leaf_tail")
        case.avg = layers
        cases.append(case)
    await bench.drive(cases, max_gap=20)
    await bench.wait_all(len(cases))
    await ClockCycles(dut.clk, 20)
    score(bench)
    tails = [rec["tag"]["seq"] for rec in bench.done if rec["nodes"] > bench.sent[rec["tag"]["seq"]].avg]
    dut._log.info(f"{len(tails)} of {len(cases)} REs searched in their tail from node L + 1")
    assert tails, "no RE with A = L reached its tail"


@cocotb.test()
async def topups_near_finish_by(dut):
    """Top-ups asked for near the finish-by time, where the turns left bound the need."""
    bench = Bench(dut, 89)
    await bench.start()
    responder = Responder(bench, delay=(0, 6), refill=0.2)
    responder.pool = 200
    rng = np.random.default_rng(89)
    rnd = random.Random(89)
    seq = 0
    for _ in range(6):
        batch = []
        for _ in range(4):
            layers = rnd.choice([2, 3, 4])
            avg = rnd.randint(layers + 4, 24)
            case = make_case(rng, seq, layers, rnd.choice([6, 8]), rnd.choice(hm.RADIUS_CODES), 5.0,
                             grant=avg, cap=avg + 100, name="topup_finish")
            case.avg = avg
            case.arrival = 0
            seq += 1
            batch.append(case)
        await FallingEdge(dut.clk)
        for case in batch:
            case.finish_by = (bench.now + TURN_CYCLES * (case.avg + rnd.randint(4, 30))) & TIME_MASK
            await load_one(bench, case)
        await bench.wait_all(len(bench.sent))
    await ClockCycles(dut.clk, 20)
    score(bench, allow_cut=True)
    bounded = [need for seq, need, held in responder.needs
               if need < min(TOPUP_LIMIT, bench.sent[seq].cap - held)]
    dut._log.info(f"{len(bounded)} of {responder.served} top-ups asked for less than the cap and the limit allow")
    assert bounded, "no need was bounded by the turns left"


REGRESSION_SEED = 1001
REGRESSION_RES = 2000
SHAPES = ["random"] * 6 + ["zero_rx", "midpoint", "equal_columns", "zero_column", "diagonal"]


@cocotb.test()
async def random_regression(dut):
    """Random shapes, layer counts, modulations, radius codes and grants under completion stalls."""
    rnd = random.Random(REGRESSION_SEED)
    cases = []
    for seq in range(REGRESSION_RES):
        layers = rnd.choice([1, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        shape = rnd.choice(SHAPES)
        if shape == "equal_columns" and layers == 1:
            shape = "random"
        radius_mode = rnd.choice(hm.RADIUS_CODES)
        snr = rnd.choice([0.0, 5.0, 10.0, 15.0, 20.0, 30.0])
        cap = rnd.choice([layers, rnd.randint(layers, 64), rnd.randint(64, 512), 512])
        grant = rnd.randint(layers, cap) if rnd.random() < 0.7 else None
        seed = rnd.randrange(1 << 30)
        order_mode = rnd.choice([0, 0, 1])
        case = stim.build(shape, seed, layers, qm, radius_mode, snr, grant, cap, order_mode, seq, "regression")
        if grant is None and not small_unlimited(case, 800):
            # Too long a tree for the run time, so it is searched to its cap instead
            case = stim.build(shape, seed, layers, qm, radius_mode, snr, cap, cap, order_mode, seq, "regression")
        cases.append(case)
    await run_cases(dut, cases, ready_prob=0.7, max_gap=3, seed=REGRESSION_SEED)


# SOFT INPUT

def soft_case(rng, seq, layers, qm, radius_mode, snr, grant=None, cap=512, post=False, strength=None,
              path="lookahead", frac_a=2, name="soft"):
    """A soft RE with a priori bytes of the given typical magnitude (0 to 127, None for random
    magnitudes), signs drawn to agree with the sent symbols three times in four, and the named
    first descent."""
    H, symbols, y, nv, _ = random_re(rng, layers, qm, snr)
    case = make_case(rng, seq, layers, qm, radius_mode, snr, grant, cap, H=H, y=y, name=name)
    sent = [bit for sym in symbols for bit in hm.SYMBOL_BITS[qm][tuple(sym)]]
    sent = [sent[case.qr.order[k] * qm + q] for k in range(layers) for q in range(qm)]
    la = []
    for bit in sent:
        size = int(rng.integers(0, 128)) if strength is None else min(127, int(abs(rng.normal(strength, 8))))
        sign = 1 if bit == 0 else -1
        if rng.random() < 0.25:
            sign = -sign
        la.append(int(np.clip(sign * size, -128, 127)))
    costs, prefer = stim.apriori_costs(case, la, frac_a)
    case.costs, case.prefer = costs, prefer
    if path == "lookahead":
        start = stim.lookahead(case, la, frac_a)
    elif path == "babai":
        start = [tuple(sym) for sym in case.rot.babai]
    else:
        start = stim.random_path(rng, case)
    stim.make_soft(case, costs, prefer, start, post)
    case.origin = (f"soft L{layers} Qm{qm} radius {radius_mode} snr {snr} post {int(post)} "
                   f"strength {strength} path {path} grant {grant} cap {cap}")
    return case


def soft_small(case, limit=1500):
    res = stim.run(case, limit=limit)
    return res.ending == "done"


@cocotb.test()
async def soft_zero_costs(dut):
    """Soft REs with every a priori byte at zero and Babai's descent give the hard search's results."""
    rng = np.random.default_rng(101)
    rnd = random.Random(101)
    cases = []
    seq = 0
    while len(cases) < 48:
        layers = rnd.choice([1, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        radius_mode = seq % 8
        unlimited = seq % 3 == 0
        grant = None if unlimited else rnd.randint(layers, 120)
        case = make_case(rng, seq, layers, qm, radius_mode, rnd.choice([10.0, 20.0, 30.0]), grant,
                         name="soft-zero")
        if unlimited and not small_unlimited(case, 800):
            continue
        nbits = layers * qm
        stim.make_soft(case, [0] * nbits, [0] * nbits, [tuple(sym) for sym in case.rot.babai],
                       post=bool(rnd.getrandbits(1)), hard_reference=True)
        cases.append(case)
        seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def soft_unlimited(dut):
    """Complete soft trees under every radius code and both output modes, node for node with the model."""
    rng = np.random.default_rng(111)
    rnd = random.Random(111)
    cases = []
    seq = 0
    while len(cases) < 64:
        layers = rnd.choice([1, 2, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        case = soft_case(rng, seq, layers, qm, seq % 8, rnd.choice([5.0, 10.0, 20.0, 30.0]),
                         post=bool(seq % 16 >= 8), strength=rnd.choice([None, 4, 20, 60, 120]),
                         path=rnd.choice(["lookahead", "lookahead", "babai", "random"]))
        if soft_small(case):
            cases.append(case)
            seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def soft_budgeted(dut):
    """Soft REs that end on their grant, some past their average budget in the tail."""
    rng = np.random.default_rng(121)
    rnd = random.Random(121)
    cases = []
    seq = 0
    for layers in (1, 2, 3, 4):
        for qm in (2, 4, 6, 8):
            for radius_mode in hm.RADIUS_CODES:
                grant = max(layers, rnd.choice([layers, layers + 1, layers + 5, 20, 64, 150]))
                cap = grant if rnd.random() < 0.5 else 512
                case = soft_case(rng, seq, layers, qm, radius_mode, rnd.choice([5.0, 12.0, 20.0, 30.0]),
                                 grant=grant, cap=cap, post=bool(rnd.getrandbits(1)),
                                 strength=rnd.choice([None, 10, 40, 120]),
                                 path=rnd.choice(["lookahead", "babai", "random"]))
                if rnd.random() < 0.5:
                    case.avg = rnd.randint(layers, grant)
                cases.append(case)
                seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def soft_clip_levels(dut):
    """Every clipped radius code in both output modes, with costs below, near and above the clip
    radius on bits that agree and disagree with the ML bit."""
    rng = np.random.default_rng(131)
    rnd = random.Random(131)
    cases = []
    seq = 0
    while len(cases) < 56:
        layers = rnd.choice([2, 3, 4])
        qm = rnd.choice([4, 6, 8])
        radius_mode = 1 + seq % 7
        case = make_case(rng, seq, layers, qm, radius_mode, rnd.choice([10.0, 20.0, 30.0]),
                         clip=rnd.choice([1, 8, 32, 64, 127]), name="soft-clip")
        if not small_unlimited(case, 800):
            continue
        ml = stim.run(case).ml_bits
        rclip = case.rot.rclip
        costs, prefer = [], []
        for b in range(layers * qm):
            scale = rnd.choice([0.0, 0.25, 0.9, 1.0, 1.1, 3.0])
            costs.append(min(stim.COST_MAX, int(rclip * scale) + rnd.randint(0, 2)))
            prefer.append(ml[b] if rnd.random() < 0.5 else 1 - ml[b])
        post = seq % 14 >= 7
        stim.make_soft(case, costs, prefer, [tuple(sym) for sym in case.rot.babai], post)
        case.name = "soft-clip"
        if soft_small(case):
            cases.append(case)
            seq += 1
    await run_cases(dut, cases)


@cocotb.test()
async def soft_excluded_path(dut):
    """First descents away from the slices, so each level starts with another symbol taken out,
    and the largest costs."""
    rng = np.random.default_rng(141)
    rnd = random.Random(141)
    cases = []
    seq = 0
    while len(cases) < 48:
        layers = rnd.choice([2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        case = make_case(rng, seq, layers, qm, seq % 8, rnd.choice([10.0, 20.0, 30.0]),
                         grant=None if seq % 2 else rnd.randint(layers, 200), name="soft-path")
        nbits = layers * qm
        if seq % 4 == 3:
            costs = [stim.COST_MAX] * nbits
        else:
            costs = [int(v) for v in rng.integers(0, 1 << rnd.choice([8, 16, 24]), nbits)]
        prefer = [int(v) for v in rng.integers(0, 2, nbits)]
        stim.make_soft(case, costs, prefer, stim.random_path(rng, case), post=bool(seq % 3 == 0))
        if case.unlimited and not soft_small(case):
            continue
        cases.append(case)
        seq += 1
    await run_cases(dut, cases)



@cocotb.test()
async def soft_finish_by_cut(dut):
    """Soft REs cut at their finish-by time after the extra set-up turn, each replayed by the model."""
    bench = Bench(dut, 151)
    await bench.start()
    rng = np.random.default_rng(151)
    rnd = random.Random(151)
    cases = []
    for seq in range(24):
        layers = rnd.choice([1, 2, 3, 4, 4])
        case = soft_case(rng, seq, layers, rnd.choice([6, 8]), seq % 8, 5.0, grant=500, cap=512,
                         post=bool(seq % 2), strength=rnd.choice([None, 30]),
                         path=rnd.choice(["lookahead", "random"]))
        case.arrival = 0
        case.finish_by = 120 + 37 * seq
        cases.append(case)
    await bench.drive(cases, max_gap=5)
    await bench.wait_all(len(cases))
    score(bench, allow_cut=True)
    cut = [rec for rec in bench.done if rec["cut"]]
    dut._log.info(f"{len(cut)} of {len(cases)} soft REs cut")
    assert len(cut) >= len(cases) // 2, f"only {len(cut)} of {len(cases)} REs were cut"


@cocotb.test()
async def soft_topups(dut):
    """Soft REs topped up late, short or never, replayed by the model with their final grants."""
    bench = Bench(dut, 161)
    await bench.start()
    Responder(bench, refill=0.004)
    rng = np.random.default_rng(161)
    rnd = random.Random(161)
    cases = []
    for seq in range(40):
        layers = rnd.choice([2, 3, 4, 4])
        qm = rnd.choice([4, 6, 8])
        avg = rnd.randint(layers, 40)
        cap = rnd.choice([avg, avg + rnd.randint(1, 40), 300])
        case = soft_case(rng, seq, layers, qm, rnd.choice(hm.RADIUS_CODES), rnd.choice([5.0, 10.0, 15.0]),
                         grant=avg, cap=cap, post=bool(rnd.getrandbits(1)), strength=rnd.choice([None, 20, 80]),
                         path=rnd.choice(["lookahead", "babai", "random"]))
        case.avg = avg
        cases.append(case)
    await bench.drive(cases, max_gap=20)
    await bench.wait_all(len(cases))
    await ClockCycles(dut.clk, 20)
    score(bench)
    done = {rec["tag"]["seq"]: rec for rec in bench.done}
    topped = [seq for seq in bench.topup if done[seq]["held"] > bench.sent[seq].grant]
    dut._log.info(f"{len(topped)} soft REs topped up")
    assert topped, "no soft RE was topped up"


@cocotb.test()
async def soft_shapes(dut):
    """Soft REs on the directed channel shapes (zero diagonals, ties, full-scale entries) with random
    costs and first descents, unlimited where the tree is small and budgeted otherwise."""
    rnd = random.Random(171)
    rng = np.random.default_rng(171)
    cases = []
    for seq in range(96):
        layers = rnd.choice([1, 2, 3, 4])
        qm = rnd.choice([2, 4, 6, 8])
        shape = rnd.choice(SHAPES[5:] + ["full_scale"])
        if shape == "equal_columns" and layers == 1:
            shape = "random"
        radius_mode = rnd.choice(hm.RADIUS_CODES)
        grant = rnd.randint(layers, 200)
        case = stim.build(shape, rnd.randrange(1 << 30), layers, qm, radius_mode, rnd.choice([5.0, 20.0, 30.0]),
                          None, 512, rnd.choice([0, 1]), seq, "soft-shape")
        nbits = layers * qm
        costs = [int(v) for v in rng.integers(0, 1 << rnd.choice([4, 12, 20, 24]), nbits)]
        if rnd.random() < 0.2:
            costs = [stim.COST_MAX] * nbits
        prefer = [int(v) for v in rng.integers(0, 2, nbits)]
        path = stim.random_path(rng, case) if rnd.random() < 0.5 else [tuple(s) for s in case.rot.babai]
        stim.make_soft(case, costs, prefer, path, post=bool(rnd.getrandbits(1)))
        if not soft_small(case, 800):
            case.unlimited = False
            case.grant = grant
            case.cap = 512
            case.results = {}
        case.origin += f" soft costs<2^{max(costs).bit_length()} post {int(case.post)}"
        cases.append(case)
    await run_cases(dut, cases, ready_prob=0.7, max_gap=3, seed=171)
