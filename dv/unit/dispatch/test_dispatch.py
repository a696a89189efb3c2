import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import hsd_model as hm
import hsd_pack as hp

NUM_ENGINES = hp.param("NUM_ENGINES")
FINISH_MARGIN = hp.param("FINISH_MARGIN")
NODE_LIMIT = (1 << 18) - 1
TIME_MASK = (1 << 24) - 1
SEQ_MASK = (1 << 16) - 1
ROB_SLOTS = 512
TOPUP_MAX = hp.param("TOPUP_MAX")


def seq_before(seq, other):
    return ((seq - other) & SEQ_MASK) >= (1 << 15)


def random_value(rng, type_name):
    return hp.unpack(type_name, rng.getrandbits(hp.width(type_name)))


def signed_time(span):
    span &= TIME_MASK
    return span - (TIME_MASK + 1) if span >= (1 << 23) else span


def expected_grant(cfg, finish_by, now):
    """Grant of a budgeted RE loaded at time now. The context's first turn starts at most 4 cycles after the
    load and its turns follow every 4 cycles, each taken when it starts before the finish-by time. The set-up
    turns come first, L for a soft RE, L - 1 for a hard one and 1 at L = 1, and every later turn counts one
    node on top of the L - 1 of the first descent. A grant at the floor L skips the set-up above level 0."""
    left = signed_time(finish_by - now)
    turns = max(0, (left - 1) // 4)
    setup = cfg["layers"] if cfg["soft_en"] else max(1, cfg["layers"] - 1)
    return min(cfg["avg"], cfg["layers"] - 1 + max(1, turns - setup))


class Bench:
    def __init__(self, dut, seed, now_start=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.now = now_start
        self.cycle = 0
        self.source = []
        self.entries = [random_value(self.rng, "rentry_t") for _ in range(16)]
        self.engine_ready_prob = 0.5
        self.erase_ready_prob = 0.5
        self.credit_delay = (4, 60)
        self.free_delay = (1, 10)
        self.auto_credit = True
        self.auto_free = True
        self.broadcasts = []  # (first seq it misses, cap, cycle)
        self.pending_bcast = []
        self.left = []  # (cycle, kind, tag or load)
        self.credits = []  # (cycle due, credit dict)
        self.frees = []  # cycle due, in slot order
        self.slot_counts = dict(take=0, left=0, free=0, loaded=0, credited=0)
        self.releases = []
        self.errors = []
        self.pool_load_at = None
        self.pool_max = 1024
        self.seq = 0
        self.last_arrival = None
        self.credit_cycles = []
        self.move_cycles = []
        self.load_cycles = []
        self.taken = []  # REs taken and not yet past the input register
        self.apr_due = []  # (cycle of the write, RE) for every reserved slot
        self.apr_writes = 0
        self.topup_req = {}  # engine: need
        self.topup_cycles = []  # (cycle, engine, nodes)
        self.credit_driven = {}
        self.load_engine = None
        self.before_drive = None
        self.after_sample = None

    async def reset(self):
        dut = self.dut
        dut.rotate_dispatch_valid.value = 0
        dut.rotate_dispatch_re.value = 0
        dut.rstore_dispatch_rd_data.value = 0
        dut.engine_dispatch_ready.value = 0
        dut.llr_dispatch_erase_ready.value = 0
        dut.llr_dispatch_credit_valid.value = 0
        dut.llr_dispatch_credit.value = 0
        dut.egress_dispatch_free.value = 0
        dut.ingest_now.value = self.now
        dut.ingest_cap_valid.value = 0
        dut.ingest_cap.value = 0
        dut.ingest_cap_seq.value = 0
        dut.ctrl_dispatch_pool_max.value = self.pool_max
        dut.ctrl_dispatch_pool_load.value = 0
        dut.engine_dispatch_topup_req.value = 0
        dut.engine_dispatch_topup_need.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1

    def make_re(self, layers=None, avg=None, cap=None, erased=False, unlimited=False, age=0,
                first=True, last=True, grp=None):
        rng = self.rng
        re = random_value(rng, "rot_out_t")
        tag = re["tag"]
        cfg = tag["cfg"]
        layers = layers or rng.randint(1, 4)
        avg = avg or rng.randint(layers, 128)
        cap = cap or rng.randint(avg, 512)
        cfg.update(layers=layers, avg=avg, cap=cap, unlimited=int(unlimited), radius_mode=0, qm=4)
        tag.update(
            seq=self.seq,
            erased=int(erased),
            arrival=self.arrival(age),
            first_in_group=int(first),
            last_in_group=int(last),
            grp=rng.randrange(16) if grp is None else grp,
        )
        self.seq = (self.seq + 1) % (1 << 16)
        return re

    def arrival(self, age):
        # Arrivals follow the RE order, as at ingest
        stamp = (self.now - age) & TIME_MASK
        if self.last_arrival is not None and ((stamp - self.last_arrival) & TIME_MASK) >= (1 << 23):
            stamp = self.last_arrival
        self.last_arrival = stamp
        return stamp

    def broadcast(self, cap):
        # It reaches every RE made before it, as ingest tags REs in order
        self.pending_bcast.append((cap, self.seq))

    async def run(self):
        dut = self.dut
        offered = None
        rd_grp = None
        while True:
            # Drive this cycle
            dut.ingest_now.value = self.now
            if self.source:
                dut.rotate_dispatch_valid.value = 1
                if offered is not self.source[0]:
                    offered = self.source[0]
                    dut.rotate_dispatch_re.value = hp.pack("rot_out_t", offered)
            else:
                dut.rotate_dispatch_valid.value = 0
            if self.pending_bcast:
                cap, first_missed = self.pending_bcast.pop(0)
                dut.ingest_cap_valid.value = 1
                dut.ingest_cap.value = cap
                dut.ingest_cap_seq.value = first_missed
                self.broadcasts.append((first_missed, cap, self.cycle))
            else:
                dut.ingest_cap_valid.value = 0
            dut.rstore_dispatch_rd_data.value = (
                hp.pack("rentry_t", self.entries[rd_grp]) if rd_grp is not None else 0
            )
            dut.engine_dispatch_ready.value = sum(
                1 << e for e in range(NUM_ENGINES) if self.rng.random() < self.engine_ready_prob
            )
            dut.llr_dispatch_erase_ready.value = int(self.rng.random() < self.erase_ready_prob)
            if self.before_drive:
                self.before_drive()
            dut.engine_dispatch_topup_req.value = sum(1 << e for e in self.topup_req)
            dut.engine_dispatch_topup_need.value = sum(need << (6 * e) for e, need in self.topup_req.items())
            # Egress frees only the slot of an RE that has left and, if budgeted, been credited
            counts = self.slot_counts
            slot_owned = counts["take"] - counts["left"] + counts["loaded"] - counts["credited"]
            slot_spare = counts["take"] - counts["free"] > slot_owned
            due = [c for c in self.credits if c[0] <= self.cycle]
            if due:
                self.credits.remove(due[0])
                counts["credited"] += not due[0][1]["unlimited"]
                self.credit_driven[self.cycle] = due[0][1]
                dut.llr_dispatch_credit_valid.value = 1
                dut.llr_dispatch_credit.value = hp.pack("pool_credit_t", due[0][1])
            else:
                dut.llr_dispatch_credit_valid.value = 0
            if self.frees and self.frees[0] <= self.cycle and slot_spare:
                self.frees.pop(0)
                counts["free"] += 1
                dut.egress_dispatch_free.value = 1
            else:
                dut.egress_dispatch_free.value = 0
            dut.ctrl_dispatch_pool_max.value = self.pool_max
            dut.ctrl_dispatch_pool_load.value = int(self.pool_load_at == self.cycle)

            # Sample the handshakes of this cycle
            await ReadOnly()
            self.check_apr_write()
            if int(dut.rotate_dispatch_valid.value) and int(dut.dispatch_rotate_ready.value):
                re = self.source.pop(0)
                self.taken.append(re)
                self.apr_due.append((self.cycle + 1, re))
                self.slot_counts["take"] += 1
            if int(dut.credit_valid_q.value):
                self.credit_cycles.append(self.cycle)
            if int(dut.s1_move.value):
                self.move_cycles.append(self.cycle)
                self.taken.pop(0)
            rd_grp = int(dut.dispatch_rstore_rd_grp.value) if int(dut.dispatch_rstore_rd_en.value) else None
            load_valid = int(dut.dispatch_engine_load_valid.value)
            if load_valid:
                self.load_engine = load_valid.bit_length() - 1
                load = hp.unpack("eng_load_t", dut.dispatch_engine_load.value)
                self.load_cycles.append(self.cycle)
                self.on_leave("load", load["rot"]["tag"], load)
            if int(dut.dispatch_llr_erase_valid.value) and int(dut.llr_dispatch_erase_ready.value):
                self.on_leave("erase", hp.unpack("re_tag_t", dut.dispatch_llr_erase_tag.value), None)
            if int(dut.dispatch_rstore_release.value):
                self.releases.append(int(dut.dispatch_rstore_release_grp.value))
            self.pool_now = (int(dut.dispatch_ctrl_pool_free.value), int(dut.dispatch_ctrl_pool_lent.value))
            topup_valid = int(dut.dispatch_engine_topup_valid.value)
            topup_nodes = int(dut.dispatch_engine_topup_nodes.value)
            if topup_valid:
                self.topup_cycles.append((self.cycle, topup_valid.bit_length() - 1, topup_nodes))
            if self.after_sample:
                self.after_sample(topup_valid, topup_nodes)
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.now = (self.now + 1) & TIME_MASK

    def check_apr_write(self):
        """The a priori entry of a reserved slot is written in the cycle after the reservation, with the
        RE's bytes, or zeros for an erased RE."""
        dut = self.dut
        write = int(dut.dispatch_apr_wr_en.value)
        due = self.apr_due and self.apr_due[0][0] == self.cycle
        if write and not due:
            self.errors.append(f"cycle {self.cycle}: a priori write without a reservation")
        elif due and not write:
            self.errors.append(f"cycle {self.cycle}: reservation of seq {self.apr_due[0][1]['tag']['seq']} not written")
            self.apr_due.pop(0)
        elif write:
            _, re = self.apr_due.pop(0)
            tag = re["tag"]
            want = 0 if tag["erased"] else re["la"]
            if int(dut.dispatch_apr_wr_slot.value) != tag["seq"] % 512:
                self.errors.append(f"seq {tag['seq']}: a priori entry written to slot "
                                   f"{int(dut.dispatch_apr_wr_slot.value)}")
            if int(dut.dispatch_apr_wr_bytes.value) != want:
                self.errors.append(f"seq {tag['seq']}: wrong a priori bytes written")
            self.apr_writes += 1

    def on_leave(self, kind, tag, load):
        self.left.append((self.cycle, kind, tag, load, self.now))
        self.slot_counts["left"] += 1
        self.slot_counts["loaded"] += kind == "load" and not tag["cfg"]["unlimited"]
        if kind == "load" and self.auto_credit:
            cfg = tag["cfg"]
            nodes = self.rng.randint(cfg["layers"] - 1, load["grant"]) if load["grant"] < NODE_LIMIT else 1000
            credit = dict(unlimited=cfg["unlimited"], avg=cfg["avg"], grant=load["grant"], nodes=nodes)
            self.credits.append((self.cycle + self.rng.randint(*self.credit_delay), credit))
        if self.auto_free:
            last = self.frees[-1] if self.frees else self.cycle
            self.frees.append(max(last, self.cycle) + self.rng.randint(*self.free_delay))

    def check_left(self, sent):
        """Order, R entries, cap, finish-by and grant bounds of every RE that left."""
        errors = self.errors
        assert len(self.left) == len(sent), f"{len(self.left)} REs left, {len(sent)} sent"
        for (cycle, kind, tag, load, now), re in zip(self.left, sent):
            exp_tag = re["tag"]
            if tag != exp_tag:
                errors.append(f"RE {exp_tag['seq']}: wrong RE or order")
                continue
            if kind != ("erase" if exp_tag["erased"] else "load"):
                errors.append(f"RE {exp_tag['seq']}: left by {kind}")
                continue
            if kind == "erase":
                continue
            cfg = exp_tag["cfg"]
            # The a priori bytes stay behind in the a priori RAM
            if load["rot"] != dict(re, la=0):
                errors.append(f"RE {exp_tag['seq']}: rotation data changed")
            if load["rent"] != self.entries[exp_tag["grp"]]:
                errors.append(f"RE {exp_tag['seq']}: wrong R store entry")
            if cfg["unlimited"]:
                if load["grant"] != NODE_LIMIT:
                    errors.append(f"RE {exp_tag['seq']}: unlimited grant {load['grant']}")
                continue
            arrival = exp_tag["arrival"]
            cap_eff = cfg["cap"]
            for first_missed, cap, bcycle in self.broadcasts:
                if bcycle <= cycle and seq_before(exp_tag["seq"], first_missed):
                    cap_eff = min(cap_eff, cap)
            if load["cap_eff"] != cap_eff:
                errors.append(f"RE {exp_tag['seq']}: cap_eff {load['cap_eff']} expected {cap_eff}")
            finish = (arrival + 4 * cap_eff + FINISH_MARGIN) & TIME_MASK
            if load["finish_by"] != finish:
                errors.append(f"RE {exp_tag['seq']}: finish_by {load['finish_by']} expected {finish}")
            grant = load["grant"]
            want = expected_grant(cfg, finish, now)
            if grant != want:
                errors.append(f"RE {exp_tag['seq']}: grant {grant} loaded {signed_time(finish - now)} cycles "
                              f"before its finish-by time, expected {want}")

    async def wait_left(self, count, limit=40000):
        for _ in range(limit):
            if len(self.left) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"only {len(self.left)} of {count} REs left")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])
        assert not self.apr_due, f"{len(self.apr_due)} reserved slots without an a priori write"
        assert self.apr_writes == self.slot_counts["take"], "a priori writes and reservations differ"
        failures = int(self.dut.u_hsd_dispatch_chk.failures.value) - self.failures_before
        assert failures == 0, f"{failures} assertion failures"


async def start(dut, seed, now_start=0):
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    bench = Bench(dut, seed, now_start)
    cocotb.start_soon(bench.run())
    await bench.reset()
    await RisingEdge(dut.clk)
    bench.failures_before = int(dut.u_hsd_dispatch_chk.failures.value)
    return bench


@cocotb.test()
async def random_flow(dut):
    """Random REs, erasures, broadcasts and engine readiness across a time wrap."""
    bench = await start(dut, 3, now_start=TIME_MASK - 3000)
    rng = bench.rng
    sent = []
    groups_with_entry = []
    for group in range(120):
        size = rng.randint(1, 12)
        # A group that never reached QR has only erased REs and none carries last_in_group
        erase_all = rng.random() < 0.15
        no_entry = erase_all and rng.random() < 0.5
        grp = group % 16
        if not no_entry:
            groups_with_entry.append(grp)
        unlimited = rng.random() < 0.1
        for index in range(size):
            erased = erase_all or (index > 0 and rng.random() < 0.1)
            re = bench.make_re(
                erased=erased,
                unlimited=unlimited,
                age=rng.choice([0, 0, 5, 300, 2000]),
                first=index == 0,
                last=index == size - 1 and not no_entry,
                grp=grp,
            )
            sent.append(re)
            bench.source.append(re)
        if rng.random() < 0.3:
            bench.broadcast(rng.randint(4, 512))
        await ClockCycles(dut.clk, rng.randint(0, 30))
    await bench.wait_left(len(sent))
    await ClockCycles(dut.clk, 200)
    bench.check_left(sent)
    assert bench.releases == groups_with_entry, "R store releases differ"
    assert bench.pool_now[1] == 0, f"pool {bench.pool_now} after all credits"
    bench.finish()
    trimmed = sum(1 for _, kind, tag, load, _ in bench.left
                  if kind == "load" and not tag["cfg"]["unlimited"] and load["grant"] < tag["cfg"]["cap"])
    dut._log.info(f"{len(sent)} REs, {trimmed} budgeted grants below the cap")


@cocotb.test()
async def broadcast_before_moved_stamp(dut):
    """A soft RE tagged before a cap broadcast but released after a decoder stall has its stamp moved past the
    broadcast. The broadcast still lowers its C', and an RE tagged after the broadcast keeps its own cap."""
    bench = await start(dut, 29)
    bench.engine_ready_prob = 1.0
    early = bench.make_re(layers=4, avg=64, cap=128)
    bench.broadcast(64)
    late = bench.make_re(layers=4, avg=64, cap=128)
    await ClockCycles(dut.clk, 400)
    moved = (bench.now - 100) & TIME_MASK
    for re in (early, late):
        re["tag"]["arrival"] = moved
        bench.source.append(re)
    await bench.wait_left(2)
    await ClockCycles(dut.clk, 100)
    assert [first_missed for first_missed, _, _ in bench.broadcasts] == [late["tag"]["seq"]]
    bench.check_left([early, late])
    bench.finish()
    caps = [load["cap_eff"] for _, _, _, load, _ in bench.left]
    assert caps == [64, 128], f"C' {caps}"


@cocotb.test()
async def broadcast_table_fold(dut):
    """Nine broadcasts before any RE is taken fold the two oldest table entries. The RE between the first two
    boundaries still takes the second broadcast's small cap."""
    bench = await start(dut, 31)
    bench.engine_ready_prob = 1.0
    first = bench.make_re(layers=2, avg=16, cap=300)
    bench.broadcast(400)
    between = bench.make_re(layers=2, avg=16, cap=300)
    bench.broadcast(20)
    after = bench.make_re(layers=2, avg=16, cap=300)
    for _ in range(7):
        bench.broadcast(400)
    await ClockCycles(dut.clk, 12)
    assert len(bench.broadcasts) == 9
    bench.source.extend([first, between, after])
    await bench.wait_left(3)
    await ClockCycles(dut.clk, 100)
    bench.check_left([first, between, after])
    bench.finish()
    caps = [load["cap_eff"] for _, _, _, load, _ in bench.left]
    assert caps == [20, 20, 300], f"C' {caps}"


@cocotb.test()
async def trim_boundaries(dut):
    """REs of every rank, hard and soft, loaded from a few cycles past their finish-by time to well before it,
    one age step at a time, so every grant from the floor L through the trimmed ones to A is loaded."""
    bench = await start(dut, 37)
    bench.engine_ready_prob = 1.0
    sent = []
    for layers in range(1, 5):
        for soft in (0, 1):
            avg, cap = layers + 6, 12
            finish_age = 4 * cap + FINISH_MARGIN
            for age in range(finish_age - 4 * (avg + 4), finish_age + 6):
                re = bench.make_re(layers=layers, avg=avg, cap=cap, age=age)
                re["tag"]["cfg"]["soft_en"] = soft
                bench.source.append(re)
                sent.append(re)
                await bench.wait_left(len(sent))
    await ClockCycles(dut.clk, 100)
    bench.check_left(sent)
    bench.finish()
    kinds = {}
    for _, _, tag, load, _ in bench.left:
        cfg = tag["cfg"]
        kind = "floor" if load["grant"] == cfg["layers"] else "full" if load["grant"] == cfg["avg"] else "trimmed"
        kinds[kind] = kinds.get(kind, 0) + 1
    dut._log.info(f"grants of {len(sent)} REs: {kinds}")
    assert all(kinds.get(kind) for kind in ("floor", "trimmed", "full")), f"grants {kinds}"


@cocotb.test()
async def trim_after_broadcast(dut):
    """An RE with time for its whole average budget waits in the load register with no engine ready while a
    broadcast lowers its C' to leave it about 35 turns. Engines become ready from the cycle of the broadcast to
    five cycles after it. The RE must load with a grant trimmed to the lowered finish-by time of its own load
    cycle, never in the cycle of the broadcast."""
    bench = await start(dut, 41)
    sent = []
    for delay in range(6):
        for layers, soft in ((4, 0), (2, 1)):
            bench.engine_ready_prob = 0.0
            re = bench.make_re(layers=layers, avg=64, cap=512, age=1000)
            re["tag"]["cfg"]["soft_en"] = soft
            bench.source.append(re)
            sent.append(re)
            await ClockCycles(dut.clk, 12)
            bench.broadcast(260)
            await ClockCycles(dut.clk, 1 + delay)
            bench.engine_ready_prob = 1.0
            await bench.wait_left(len(sent))
            cycle, _, _, load, _ = bench.left[-1]
            broadcast_cycle = bench.broadcasts[-1][2]
            assert cycle > broadcast_cycle, f"loaded in cycle {cycle}, broadcast in {broadcast_cycle}"
            assert load["cap_eff"] == 260 and layers < load["grant"] < 64, \
                f"C' {load['cap_eff']}, grant {load['grant']}"
    bench.check_left(sent)
    bench.finish()


class Engines:
    """Engines seen from the dispatcher: live REs, one top-up request per engine, completions.

    Every cycle the pool registers, the top-up choice and its amount are compared with the
    model's Pool, with the completion, the dispatch and the top-up of a cycle applied in that
    order, the dispatch being the load. A trimmed grant is checked against L and A here and
    against the finish-by time in check_left, and the model takes it as the trim.
    """

    def __init__(self, bench, pool_max, end_prob=0.01, req_prob=0.2):
        self.bench = bench
        self.rng = bench.rng
        self.ref = hm.Pool(pool_max)
        self.live = {e: [] for e in range(NUM_ENGINES)}
        self.req = {}  # engine: RE record
        self.asks = []  # (cycle, engine, RE record) of requests to start
        self.last = NUM_ENGINES - 1
        self.end_prob = end_prob
        self.req_prob = req_prob
        self.checking = False
        self.served = self.waited = self.short = self.withdrawn = 0
        self.trimmed = self.clamped = 0
        self.met = 0  # cycles with a completion, a trimmed dispatch and a top-up
        self.errors = bench.errors
        bench.auto_credit = False
        bench.before_drive = self.before_drive
        bench.after_sample = self.after_sample

    def add(self, engine, load):
        tag = load["rot"]["tag"]
        cfg = tag["cfg"]
        if cfg["unlimited"]:
            self.bench.credits.append((self.bench.cycle + 20, dict(unlimited=1, avg=cfg["avg"],
                                                                   grant=load["grant"], nodes=1000)))
            return
        self.live[engine].append(dict(seq=tag["seq"], avg=cfg["avg"], cap=cfg["cap"],
                                      layers=cfg["layers"], grant=load["grant"]))

    def find(self, seq):
        for engine, res in self.live.items():
            for re in res:
                if re["seq"] == seq:
                    return engine, re
        raise AssertionError(f"RE {seq} is not live")

    def ask(self, seq, cycle):
        """Starts a request for a live RE in the given cycle."""
        engine, re = self.find(seq)
        self.asks.append((cycle, engine, re))

    def finish(self, seq, nodes, cycle):
        """Ends a live RE, with its credit driven at the given cycle."""
        engine, re = self.find(seq)
        self.live[engine].remove(re)
        if self.req.get(engine) is re:
            del self.req[engine]
        self.bench.credits.append((cycle, dict(unlimited=0, avg=re["avg"], grant=re["grant"],
                                               nodes=nodes)))

    def dispatch(self, load):
        tag = load["rot"]["tag"]
        cfg = tag["cfg"]
        grant = load["grant"]
        if cfg["unlimited"]:
            exp = self.ref.dispatch(cfg["avg"], cfg["cap"], cfg["layers"], unlimited=True)
            if grant != exp:
                self.errors.append(f"seq {tag['seq']}: unlimited grant {grant}")
            return False
        room = self.ref.pool_max - self.ref.B - self.ref.P
        exp = self.ref.dispatch(cfg["avg"], cfg["cap"], cfg["layers"], trim=grant)
        if grant != exp:
            self.errors.append(f"seq {tag['seq']}: grant {grant} outside [L, A] = "
                               f"[{cfg['layers']}, {cfg['avg']}]")
        trimmed = grant < cfg["avg"]
        self.trimmed += trimmed
        self.clamped += trimmed and cfg["avg"] - grant > room
        return trimmed

    def before_drive(self):
        rng = self.rng
        for ask in [a for a in self.asks if a[0] <= self.bench.cycle]:
            self.asks.remove(ask)
            self.req[ask[1]] = ask[2]
        for engine, res in self.live.items():
            for re in list(res):
                if rng.random() < self.end_prob:
                    res.remove(re)
                    if self.req.get(engine) is re:
                        del self.req[engine]
                        self.withdrawn += 1
                    nodes = rng.randint(re["layers"] - 1, re["grant"])
                    self.bench.credits.append((self.bench.cycle, dict(unlimited=0, avg=re["avg"],
                                                                      grant=re["grant"], nodes=nodes)))
            if engine not in self.req and rng.random() < self.req_prob:
                asking = [re for re in res if re["avg"] <= re["grant"] < re["cap"]]
                if asking:
                    self.req[engine] = rng.choice(asking)
        self.bench.topup_req = {e: min(TOPUP_MAX, re["cap"] - re["grant"]) for e, re in self.req.items()}

    def after_sample(self, valid, nodes):
        bench = self.bench
        cycle = bench.cycle
        load = None
        if bench.load_engine is not None and bench.left and bench.left[-1][0] == cycle:
            load = bench.left[-1][3]
            self.add(bench.load_engine, load)
        bench.load_engine = None
        if not self.checking:
            return
        if bench.pool_now != (self.ref.P, self.ref.B):
            self.errors.append(f"cycle {cycle}: pool {bench.pool_now} expected {(self.ref.P, self.ref.B)}")
            self.ref.P, self.ref.B = bench.pool_now
        if bench.pool_load_at == cycle:
            # A write of POOL_MAX, only while idle, refills the pool
            self.ref = hm.Pool(bench.pool_max)
            if valid:
                self.errors.append(f"cycle {cycle}: top-up {valid:#x} during a pool reload")
            return
        credit = bench.credit_driven.get(cycle - 1)
        completed = bool(credit and not credit["unlimited"])
        if completed:
            self.ref.complete(credit["avg"], credit["grant"], credit["nodes"])
        trimmed = load is not None and self.dispatch(load)
        asking = [e for e in range(NUM_ENGINES) if e in self.req]
        if not asking:
            if valid:
                self.errors.append(f"cycle {cycle}: top-up {valid:#x} with no request")
            return
        if self.ref.P == 0:
            self.waited += 1
            if valid:
                self.errors.append(f"cycle {cycle}: top-up {valid:#x} from an empty pool")
            return
        engine = next(e for e in asking if e > self.last) if any(e > self.last for e in asking) else asking[0]
        re = self.req[engine]
        need = min(TOPUP_MAX, re["cap"] - re["grant"])
        if valid == 1 << engine and re["grant"] + nodes > re["cap"]:
            self.errors.append(f"cycle {cycle}: top-up of {nodes} takes grant {re['grant']} past cap {re['cap']}")
        d = self.ref.topup(re["cap"], re["grant"])
        if valid != 1 << engine or nodes != d:
            self.errors.append(f"cycle {cycle}: top-up {valid:#x} of {nodes}, expected engine {engine} with {d}")
        self.last = engine
        self.served += 1
        self.short += d < need
        self.met += completed and trimmed
        re["grant"] += d
        del self.req[engine]

    async def drain(self):
        """Ends every live RE and waits for the pool to settle."""
        self.end_prob = 1.0
        await ClockCycles(self.bench.dut.clk, 8)
        while self.bench.credits:
            await ClockCycles(self.bench.dut.clk, 1)
        await ClockCycles(self.bench.dut.clk, 4)


async def start_engines(bench, pool_max, **kwargs):
    engines = Engines(bench, pool_max, **kwargs)
    await ClockCycles(bench.dut.clk, 4)
    assert bench.pool_now == (pool_max, 0), f"pool {bench.pool_now} after reset"
    engines.checking = True
    return engines


@cocotb.test()
async def pool_lockstep(dut):
    """Grants, top-ups and pool registers against the reference pool, cycle by cycle."""
    bench = await start(dut, 7)
    bench.pool_max = 512
    bench.pool_load_at = bench.cycle + 1
    await ClockCycles(dut.clk, 2)
    engines = await start_engines(bench, 512)
    rng = bench.rng
    sent = []
    for step in range(300):
        layers = rng.randint(1, 4)
        avg = rng.choice([layers, rng.randint(layers, 64)])
        cap = rng.choice([avg, rng.randint(avg, 128), 512])
        re = bench.make_re(layers=layers, avg=avg, cap=cap, unlimited=rng.random() < 0.05)
        bench.source.append(re)
        sent.append(re)
        await ClockCycles(dut.clk, rng.randint(0, 6))
    await bench.wait_left(len(sent))
    await engines.drain()
    bench.check_left(sent)
    bench.finish()
    assert bench.pool_now == (engines.ref.P, 0), f"pool {bench.pool_now} after every completion"
    dut._log.info(f"{engines.served} top-ups, {engines.short} cut by the pool, {engines.waited} cycles "
                  f"waiting on an empty pool, {engines.withdrawn} requests withdrawn")
    assert engines.served > 100 and engines.short and engines.waited and engines.withdrawn
    # Fresh REs have time for their whole average budget
    assert engines.trimmed == 0, f"{engines.trimmed} grants trimmed"


# Arrival age that puts the finish-by time of an RE with cap 64 at its arrival at the dispatcher
AGE_PAST = 4 * 64 + FINISH_MARGIN


@cocotb.test()
async def pool_trimmed(dut):
    """Trimmed grants give the rest of A to the pool, in lockstep with the model's pool."""
    bench = await start(dut, 11)
    bench.pool_max = 512
    bench.pool_load_at = bench.cycle + 1
    await ClockCycles(dut.clk, 2)
    engines = await start_engines(bench, 512)
    rng = bench.rng
    sent = []
    for step in range(300):
        layers = rng.randint(1, 4)
        avg = rng.randint(layers, 64)
        cap = rng.choice([avg, rng.randint(avg, 128), 512])
        # One age for every RE keeps arrivals in order, and leaves an RE with a small cap few turns
        re = bench.make_re(layers=layers, avg=avg, cap=cap, age=300, unlimited=rng.random() < 0.05)
        bench.source.append(re)
        sent.append(re)
        await ClockCycles(dut.clk, rng.randint(0, 6))
    await bench.wait_left(len(sent))
    await engines.drain()
    bench.check_left(sent)
    bench.finish()
    assert bench.pool_now == (engines.ref.P, 0), f"pool {bench.pool_now} after every completion"
    dut._log.info(f"{engines.trimmed} trimmed grants, {engines.clamped} returns cut by the ceiling, "
                  f"{engines.served} top-ups, {engines.short} cut by the pool")
    assert engines.trimmed > 50 and engines.clamped and engines.served > 50 and engines.short


@cocotb.test()
async def trimmed_same_cycle(dut):
    """A completion, a trimmed dispatch and a top-up in one cycle apply in that order."""
    bench = await start(dut, 23)
    bench.engine_ready_prob = 1.0
    bench.pool_max = 512
    bench.pool_load_at = bench.cycle + 1
    await ClockCycles(dut.clk, 2)
    engines = await start_engines(bench, 512, end_prob=0.0, req_prob=0.0)
    sent = []
    for offset in (-2, -1, 0, 1, 2):
        for delay in range(7):
            bench.pool_load_at = bench.cycle + 1
            await ClockCycles(dut.clk, 4)
            assert bench.pool_now == (512, 0), f"pool {bench.pool_now} after a reload"
            # One RE tops itself up to its cap of 512, which leaves 4 free nodes, and another waits.
            # Every finish-by time here has passed, so only the RE with A above L is trimmed.
            big = bench.make_re(layers=4, avg=4, cap=512, age=AGE_PAST)
            waiting = bench.make_re(layers=4, avg=4, cap=36, age=AGE_PAST)
            bench.source.extend([big, waiting])
            sent.extend([big, waiting])
            await bench.wait_left(len(sent))
            await ClockCycles(dut.clk, 1)
            big_engine, big_re = engines.find(big["tag"]["seq"])
            while big_re["grant"] < 512:
                if big_engine not in engines.req:
                    engines.req[big_engine] = big_re
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, 3)
            assert bench.pool_now == (4, 508), f"pool {bench.pool_now}"
            # The completion returns 500 nodes the cycle after it is driven, while a trimmed RE
            # returns 60 at dispatch and the waiting RE asks near the same cycle
            credit_at = bench.cycle + 8
            engines.finish(big["tag"]["seq"], 12, credit_at)
            engines.ask(waiting["tag"]["seq"], credit_at + 1 + offset)
            trimmed = bench.make_re(layers=4, avg=64, cap=64, age=AGE_PAST)
            await ClockCycles(dut.clk, 2 + delay)
            bench.source.append(trimmed)
            sent.append(trimmed)
            await bench.wait_left(len(sent))
            _, waiting_re = engines.find(waiting["tag"]["seq"])
            while waiting_re["grant"] == 4:
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, 2)
            engines.finish(waiting["tag"]["seq"], 4, bench.cycle)
            engines.finish(trimmed["tag"]["seq"], 4, bench.cycle + 1)
            await ClockCycles(dut.clk, 6)
            assert bench.pool_now[1] == 0, f"pool {bench.pool_now} after every completion"
    bench.check_left(sent)
    bench.finish()
    dut._log.info(f"{engines.met} of 35 runs met a completion, a trimmed dispatch and a top-up in "
                  f"one cycle, {engines.clamped} returns cut by the ceiling")
    assert engines.trimmed == 35, f"{engines.trimmed} trimmed grants"
    assert engines.met and engines.clamped


class Asker:
    """Top-up requests of chosen engines from a given cycle on, up to a cap or a single service."""

    def __init__(self, bench):
        self.bench = bench
        self.asks = {}
        bench.before_drive = self.drive
        bench.after_sample = self.sample

    def ask(self, engine, grant, cap, start, once=False):
        self.asks[engine] = dict(grant=grant, cap=cap, start=start, once=once, served=[])
        return self.asks[engine]

    def drive(self):
        self.bench.topup_req = {e: min(TOPUP_MAX, a["cap"] - a["grant"]) for e, a in self.asks.items()
                                if self.bench.cycle >= a["start"] and a["grant"] < a["cap"]
                                and not (a["once"] and a["served"])}

    def sample(self, valid, nodes):
        if valid:
            ask = self.asks[valid.bit_length() - 1]
            ask["grant"] += nodes
            ask["served"].append((self.bench.cycle, nodes))


@cocotb.test()
async def same_cycle_credit(dut):
    """A completion, a dispatch and a top-up in one cycle apply in that order."""
    bench = await start(dut, 19)
    bench.auto_credit = False
    bench.engine_ready_prob = 1.0
    bench.pool_max = 512
    asker = Asker(bench)
    sent = []
    met = 0
    for offset in (-2, -1, 0, 1, 2):
        for delay in range(7):
            bench.pool_load_at = bench.cycle + 1
            await ClockCycles(dut.clk, 4)
            assert bench.pool_now == (512, 0)
            # One RE tops itself up to its cap of 512, which leaves 4 free nodes, and another waits
            first = bench.make_re(layers=4, avg=4, cap=512)
            waiting = bench.make_re(layers=4, avg=4, cap=36)
            bench.source.extend([first, waiting])
            sent.extend([first, waiting])
            await bench.wait_left(len(sent))
            assert bench.left[-2][3]["grant"] == 4 and bench.left[-1][3]["grant"] == 4
            fill = asker.ask(0, 4, 512, bench.cycle)
            while fill["grant"] < 512:
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, 3)
            assert bench.pool_now == (4, 508), f"pool {bench.pool_now}"
            # The completion returns 500 nodes, applied the cycle after it is driven, while a third RE
            # is dispatched and the waiting RE asks for a top-up near the same cycle
            credit_at = bench.cycle + 8
            bench.credits.append((credit_at, dict(unlimited=0, avg=4, grant=512, nodes=12)))
            ask = asker.ask(1, 4, 36, credit_at + 1 + offset, once=True)
            third = bench.make_re(layers=4, avg=4, cap=512)
            await ClockCycles(dut.clk, 2 + delay)
            bench.source.append(third)
            sent.append(third)
            await bench.wait_left(len(sent))
            while not ask["served"]:
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, 4)
            served_at, nodes = ask["served"][0]
            applied = bench.credit_cycles[-1]
            met += applied == served_at == bench.load_cycles[-1]
            early = served_at < applied
            expected = 4 if early else 32
            assert nodes == expected, f"offset {offset}: top-up {nodes} expected {expected}"
            free = 500 if early else 504 - 32
            assert bench.pool_now == (free, expected), f"pool {bench.pool_now} expected {(free, expected)}"
            bench.credits.append((bench.cycle, dict(unlimited=0, avg=4, grant=4 + expected, nodes=4)))
            bench.credits.append((bench.cycle + 1, dict(unlimited=0, avg=4, grant=4, nodes=4)))
            await ClockCycles(dut.clk, 6)
            # Both grants were spent down to 4 nodes, so the top-up stays spent
            assert bench.pool_now == (504, 0), f"pool {bench.pool_now} after every completion"
            asker.asks.clear()
    dut._log.info(f"{met} of 35 runs met a completion, a dispatch and a top-up in one cycle")
    assert met, "no completion met a dispatch and a top-up in one cycle"
    bench.check_left(sent)
    bench.finish()


@cocotb.test()
async def slots_full(dut):
    """Reservation stalls at 512 slots in use and resumes on a free."""
    bench = await start(dut, 29)
    bench.auto_free = False
    bench.erase_ready_prob = 1.0
    sent = [bench.make_re(erased=True, grp=0, first=False, last=False) for _ in range(ROB_SLOTS + 8)]
    bench.source.extend(sent)
    await bench.wait_left(ROB_SLOTS)
    await ClockCycles(dut.clk, 50)
    assert len(bench.left) == ROB_SLOTS, f"{len(bench.left)} REs passed with every slot taken"
    for index in range(8):
        bench.frees.append(bench.cycle + 2 * index)
    await bench.wait_left(ROB_SLOTS + 8)
    bench.check_left(sent)
    bench.finish()


@cocotb.test()
async def load_rate(dut):
    """With engines free, REs load at one every two cycles, engines in turn."""
    bench = await start(dut, 31)
    bench.engine_ready_prob = 1.0
    sent = [bench.make_re() for _ in range(100)]
    bench.source.extend(sent)
    await bench.wait_left(len(sent))
    cycles = [entry[0] for entry in bench.left]
    span = cycles[-1] - cycles[0]
    dut._log.info(f"100 REs loaded over {span} cycles")
    assert span <= 2 * 99, f"100 REs took {span} cycles"
    engines = [entry[3]["rot"]["tag"]["seq"] for entry in bench.left]
    assert engines == [re["tag"]["seq"] for re in sent]
    bench.check_left(sent)
    bench.finish()
