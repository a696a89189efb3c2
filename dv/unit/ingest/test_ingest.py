"""Stream parsing, tagging and admission tests of ingest, from the interface note."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import hsd_pack

CLK_NS = 2.604
KIND_RX = 4
PENDING_MAX = hsd_pack.param("PENDING_MAX")
PENDING_MAX_SOFT = hsd_pack.param("PENDING_MAX_SOFT")
LA_DELAY = 4  # received vector taken to the look-ahead offer, staging write, read and buffer
LA_APR_DELAY = 3  # a priori beat taken to the offer of the first RE that it completes
QUEUE_DEPTH = 16
PACE_BYTES = 256
PACE_STEP = 16
TIME_MASK = (1 << 24) - 1


def make_desc(**fields):
    desc = dict(first_prb=0, num_prb=1, num_sym=1, layers=4, qm=4, group=4, order_mode=0,
                radius_mode=1, unlimited=0, stat_en=1, soft_en=0, post=0, frac=1, apr_frac=0, avg=32,
                cap=64, clip=60, alloc_num=1)
    desc.update(fields)
    return desc


def beat(kind, sym, first=False, upper=0, data=None, last=False):
    """One input beat; `upper` is tuser 23:8 (allocation number or noise variance)."""
    user = kind | sym << 3 | int(first) << 7 | upper << 8
    return dict(data=random.getrandbits(128) if data is None else data, user=user, last=last)


def alloc_stream(desc):
    """Every beat of one allocation in stream order."""
    beats = []
    groups = 12 * desc["num_prb"] // desc["group"]
    for sym in range(desc["num_sym"]):
        for grp in range(groups):
            for col in range(desc["layers"]):
                first = sym == 0 and grp == 0 and col == 0
                beats.append(beat(col, sym, first, desc["alloc_num"] if first else 0))
            for sub in range(desc["group"]):
                last = grp == groups - 1 and sub == desc["group"] - 1
                beats.append(beat(KIND_RX, sym, upper=random.getrandbits(16), last=last))
    return beats


class Model:
    """Parser, tagger, erasure rules and admission state written from the interface note.

    Erased REs are produced as soon as a beat decides them, so their arrival time is
    not predicted; the admission counters are exact only while nothing was erased."""

    def __init__(self):
        self.active = None
        self.seq = 0
        self.grp = 0
        self.groups = []
        self.res = []
        self.drops = 0
        self.shorts = 0
        self.notlasts = 0
        self.erased = 0
        self.skips = 0
        self.caps = []
        self.bucket = PACE_BYTES
        self.pending = 0
        self.outstanding = 0

    def expect_rx(self):
        return self.active is not None and self.active["mode"] == "run" and self.active["col"] is None

    def re_bytes(self):
        desc = self.active["desc"]
        return desc["layers"] * desc["qm"]

    def limit(self):
        desc = self.active["desc"]
        return 32768 if desc["unlimited"] else 64 * desc["cap"]

    def admit(self):
        bytes_ = self.re_bytes()
        desc = self.active["desc"]
        pending_max = PENDING_MAX_SOFT if desc["soft_en"] and desc["layers"] > 1 else PENDING_MAX
        return (self.pending < pending_max and self.bucket >= bytes_
                and self.outstanding + bytes_ <= self.limit())

    def emit(self, erased, item=None, now=None):
        """The RE at the current position, received or erased, and the step past it."""
        state = self.active
        desc = state["desc"]
        last_sym = state["sc"] == 12 * desc["num_prb"] - 1
        last_alloc = last_sym and state["sym"] == desc["num_sym"] - 1
        last_group = state["sub"] == desc["group"] - 1
        cfg = {name: desc[name] for name in hsd_pack.zero("re_cfg_t")}
        tag = dict(seq=self.seq, alloc=state["tag"], grp=self.grp, index=state["index"],
                   first_in_group=int(state["sub"] == 0),
                   last_in_group=int(last_group and state["grp_ok"]),
                   last_in_alloc=int(last_alloc), erased=int(erased), zapr=0, arrival=now, cfg=cfg)
        record = dict(tag=tag)
        if not erased:
            record.update(y=hsd_pack.unpack("ant_vec_t", item["data"]), nv=item["user"] >> 8, la=0)
        if state["sub"] == 0 and state["grp_ok"]:
            # QR takes the group with its first RE, whose vector is the pilot
            pilot = record["y"] if not erased else hsd_pack.zero("ant_vec_t")
            self.groups.append(dict(grp=self.grp, layers=desc["layers"], qm=desc["qm"],
                                    order_mode=desc["order_mode"],
                                    h=[hsd_pack.unpack("ant_vec_t", col) for col in state["h"]],
                                    pilot=pilot, soft_en=desc["soft_en"]))
        self.res.append(record)
        self.erased += int(erased)
        self.pending += 1
        self.bucket -= self.re_bytes()
        self.outstanding += self.re_bytes()
        self.seq = (self.seq + 1) & 0xFFFF
        state["index"] += 1
        state["sub"] += 1
        state["sc"] += 1
        state["col"] = None
        if last_group:
            state["sub"] = 0
            state["col"] = 0
            state["h"] = [0, 0, 0, 0]
            if state["grp_ok"]:
                self.grp = (self.grp + 1) & 15
            state["grp_ok"] = False
        if last_sym:
            state["sc"] = 0
            state["sym"] += 1
        if last_alloc:
            # A drop that reaches the allocation's end keeps it open until a flagged beat
            self.active = dict(mode="spent") if state["mode"] == "drop" else None

    def erase_until(self, stop_sym):
        """Erases from the current position up to the first RE of symbol `stop_sym`."""
        while self.active is not None and self.active["mode"] != "spent" and self.active["sym"] < stop_sym:
            self.emit(True)

    def accept(self, item, now, pend):
        """One accepted beat; `pend` is the queue of pending (tag, descriptor)."""
        user = item["user"]
        kind, sym, first = user & 7, (user >> 3) & 15, (user >> 7) & 1
        state = self.active
        started = False
        if first and state is not None:
            # A flagged beat closes the allocation and is then taken as a first beat
            if state["mode"] == "run":
                self.drops += 1
            if state["mode"] != "spent":
                state["mode"] = "close"
                self.erase_until(state["desc"]["num_sym"])
            self.active = None
        if self.active is None:
            number = (user >> 8) & 0xFF
            first_beat = first and kind == 0 and sym == 0
            numbers = [desc["alloc_num"] for _, desc in pend]
            if first_beat and number in numbers[1:] and numbers[0] != number:
                # Every descriptor ahead of the oldest match is skipped, all REs erased
                for _ in range(numbers.index(number)):
                    tag, desc = pend.popleft()
                    self.drops += 1
                    self.skips += 1
                    self.active = dict(tag=tag, desc=desc, mode="run", sym=0, sc=0, col=0, sub=0,
                                       index=0, grp_ok=False, h=[0, 0, 0, 0])
                    self.erase_until(desc["num_sym"])
            if first_beat and pend and number == pend[0][1]["alloc_num"]:
                tag, desc = pend.popleft()
                self.active = dict(tag=tag, desc=desc, mode="run", sym=0, sc=0, col=0, sub=0,
                                   index=0, grp_ok=False, h=[0, 0, 0, 0])
                if not desc["unlimited"]:
                    self.caps.append((desc["cap"], self.seq))
                started = True
            else:
                self.drops += 1
                return
        state = self.active
        if state["mode"] == "spent":
            self.drops += 1
            return
        desc = state["desc"]
        if state["mode"] == "drop":
            if first or kind != 0 or not state["sym"] <= sym < desc["num_sym"]:
                self.drops += 1
                return
            self.erase_until(sym)
            state["mode"] = "run"
        expected = KIND_RX if state["col"] is None else state["col"]
        if kind != expected or sym != state["sym"]:
            self.drops += 1
            state["mode"] = "drop"
            self.erase_until(state["sym"] + 1)
            return
        last_sym = state["col"] is None and state["sc"] == 12 * desc["num_prb"] - 1
        if item["last"] and not last_sym:
            self.shorts += 1
        if last_sym and not item["last"]:
            self.notlasts += 1
        if state["col"] is not None:
            state["h"][kind] = item["data"]
            state["col"] += 1
            if state["col"] == desc["layers"]:
                state["col"] = None
                state["grp_ok"] = True
        else:
            self.emit(False, item, now)
        if item["last"] and not last_sym:
            self.erase_until(sym + 1)


APR_WINDOW = 64
SEQ_MASK = (1 << 20) - 1


def apr_stream(desc, number=None, data=None, last=True):
    """Every a priori beat of one soft allocation; `data` gives its bytes, random by default."""
    size = desc["layers"] * desc["qm"]
    count = 12 * desc["num_prb"] * desc["num_sym"] * size
    data = [random.getrandbits(8) for _ in range(count)] if data is None else data
    beats = []
    for start in range(0, count, 16):
        chunk = data[start:start + 16] + [random.getrandbits(8) for _ in range(16)]
        # The first beat carries the allocation number, the others their index
        if start == 0:
            user = (desc["alloc_num"] if number is None else number) | 1 << 8
        else:
            user = (start // 16) & 0xFF
        beats.append(dict(data=sum(byte << 8 * k for k, byte in enumerate(chunk[:16])), user=user,
                          last=last and start + 16 >= count))
    return beats


def apr_beat(number=None, last=False):
    """One loose a priori beat, flagged when it carries a number."""
    user = 0 if number is None else number | 1 << 8
    return dict(data=random.getrandbits(128), user=user, last=last)


class AprModel:
    """The a priori stream's match, skip, drop, close, index and window rules, written from the
    interface note. Each soft RE gets an outcome once settled: its bytes, ZAPR, or erased.
    The events of one beat are reported one a cycle, and no beat is taken meanwhile."""

    def __init__(self):
        self.ring = []
        self.head = 0
        self.open = False
        self.taken = []
        self.done = 0
        self.outcome = {}
        self.amisorder = 0
        self.ashort = 0
        self.anotlast = 0
        self.beats_taken = 0
        self.waits = 0
        self.index = 0  # index of the next beat of the open allocation
        self.owed = 0  # events still to report
        self.events_now = 0
        self.misindexed = 0
        self.stray = 0

    def soft_entry(self, seq):
        for entry in self.ring:
            if (seq - entry["first"]) & SEQ_MASK < entry["res"]:
                return entry
        return None

    def pending(self):
        return len(self.ring) - self.head

    def end(self, kind):
        entry = self.ring[self.head]
        for index in range(self.done, entry["res"]):
            self.outcome[(entry["first"] + index) & SEQ_MASK] = (kind,)
        self.open = False
        self.head += 1

    def event(self):
        self.amisorder += 1
        self.events_now += 1

    def tick(self):
        """End of a cycle; returns whether an AMISORDER event leaves in it."""
        pulse = bool(self.owed or self.events_now)
        if self.owed:
            self.owed -= 1
        elif self.events_now:
            self.owed = self.events_now - 1
        self.events_now = 0
        return pulse

    def take(self, item):
        entry = self.ring[self.head]
        size = entry["size"]
        self.taken.extend((item["data"] >> 8 * k) & 0xFF for k in range(16))
        self.beats_taken += 1
        self.index = (self.index + 1) & 0xFF
        complete = min(len(self.taken) // size, entry["res"])
        for index in range(self.done, complete):
            self.outcome[(entry["first"] + index) & SEQ_MASK] = ("bytes", self.taken[index * size:(index + 1) * size])
        self.done = complete
        if complete == entry["res"]:
            self.anotlast += int(not item["last"])
            self.open = False
            self.head += 1
        elif item["last"]:
            self.ashort += 1
            self.end("zapr")

    def offer(self, item, oldest):
        """One offered beat while ENABLE is set; returns whether it is taken."""
        if not self.pending() or self.owed:
            return False
        flagged = (item["user"] >> 8) & 1
        number = item["user"] & 0xFF
        if flagged:
            if self.open:
                self.event()
                self.end("erased")
            numbers = [entry["number"] for entry in self.ring[self.head:]]
            if number not in numbers:
                self.event()
                return True
            for _ in range(numbers.index(number)):
                self.event()
                self.done = 0
                self.end("erased")
            entry = self.ring[self.head]
            if (entry["first"] + 15 // entry["size"] - oldest) & SEQ_MASK >= APR_WINDOW:
                self.waits += 1
                return False
            self.open = True
            self.done = 0
            self.taken = []
            self.index = 0
            self.take(item)
            return True
        if not self.open:
            self.stray += 1
            self.event()
            return True
        if number != self.index:
            self.misindexed += 1
            self.event()
            self.end("zapr")
            return True
        entry = self.ring[self.head]
        last = min((len(self.taken) + 15) // entry["size"], entry["res"] - 1)
        if (entry["first"] + last - oldest) & SEQ_MASK >= APR_WINDOW:
            self.waits += 1
            return False
        self.take(item)
        return True


class Bench:
    def __init__(self, dut):
        self.dut = dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        # stall and hold are a probability or a function of the cycle
        self.knobs = dict(valid=1.0, qr_ready=1.0, rot_ready=1.0, stall=0.0, hold=0.0, egress=True,
                          dispatch=True, dispatch_delay=(1, 6), enable=True, apr_valid=1.0, la_ready=1.0)
        self.quiet()

    def quiet(self):
        dut = self.dut
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tlast.value = 0
        dut.ctrl_ingest_enable.value = 0
        dut.ctrl_ingest_pend_valid.value = 0
        dut.ctrl_ingest_pend_desc.value = 0
        dut.ctrl_ingest_pend_tag.value = 0
        dut.ctrl_ingest_pend_numbers.value = 0
        dut.ctrl_ingest_pend_mask.value = 0
        dut.qr_ingest_ready.value = 0
        dut.rotate_ingest_ready.value = 0
        dut.la_ingest_ready.value = 0
        dut.dispatch_ingest_taken.value = 0
        dut.egress_ingest_bytes.value = 0
        dut.egress_ingest_stall.value = 0
        dut.ctrl_ingest_budget_hold.value = 0
        dut.s_axis_apr_tvalid.value = 0
        dut.s_axis_apr_tdata.value = 0
        dut.s_axis_apr_tuser.value = 0
        dut.s_axis_apr_tlast.value = 0
        dut.ctrl_ingest_soft_numbers.value = 0
        dut.ctrl_ingest_soft_first.value = 0
        dut.ctrl_ingest_soft_res.value = 0
        dut.ctrl_ingest_soft_bytes.value = 0
        dut.ctrl_ingest_soft_tail.value = 0
        dut.ctrl_ingest_soft_lead_last.value = 0
        dut.ctrl_ingest_soft_lead_done.value = 0
        dut.ctrl_ingest_soft_lead_part.value = 0

    async def reset(self, cycles=3):
        """Reset, checking that no beat is taken meanwhile, then let the bucket fill."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.quiet()
        dut.s_axis_tvalid.value = 1
        dut.ctrl_ingest_enable.value = 1
        # A flagged a priori beat that would match and fit is offered throughout
        dut.s_axis_apr_tvalid.value = 1
        dut.s_axis_apr_tuser.value = 1 << 8
        dut.ctrl_ingest_soft_tail.value = 1
        dut.ctrl_ingest_soft_bytes.value = 8
        dut.ctrl_ingest_soft_res.value = 12
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert int(dut.s_axis_tready.value) == 0, "tready high in reset"
            assert int(dut.s_axis_apr_tready.value) == 0, "a priori tready high in reset"
            assert int(dut.ingest_qr_valid.value) == 0
            assert int(dut.ingest_rotate_valid.value) == 0
            assert int(dut.ingest_la_valid.value) == 0
        self.quiet()
        dut.rst_n.value = 1
        await ReadOnly()
        assert int(dut.ingest_now.value) == 0
        self.model = Model()
        self.now = 1
        self.groups = []
        self.res = []
        self.res_cycles = []
        self.la_res = []  # REs handed to the look-ahead unit, with their cycles
        self.la_cycles = []
        self.apr_cycles = []  # cycle of every a priori beat taken
        self.caps = []
        self.drops = 0
        self.shorts = 0
        self.notlasts = 0
        self.takes = 0
        self.dispatch_queue = deque()
        self.sendable = 0
        self.cycle = 0
        self.max_pending = 0
        self.rx_log = []  # (cycle, stalled, allocation tag, stamp) of every received vector taken
        self.qr_log = []  # cycle of every group taken by QR
        self.offset = 0  # cycles in which only ingest's own time base stopped
        self.seq_base = 0  # sequence number of the first RE after reset
        self.release_offsets = []
        self.apr_pulse_due = False
        self.amisorder_log = []  # (cycle, pulse) of every cycle run
        self.rx_before = False
        self.stalled_take_before = False
        self.hold_before = False
        self.apr = AprModel()
        self.announced = 0  # REs of every descriptor handed to run, in push order
        self.apr_beats = deque()
        self.apr_current = None
        self.apr_events = dict(amisorder=0, ashort=0, anotlast=0)
        self.apr_wait_cycles = 0
        self.exact_cycles = 0

    def soft_ring(self, descs):
        """Pushes `descs`: each soft one enters the ring with the sequence number of its first RE."""
        for desc in descs:
            res = 12 * desc["num_prb"] * desc["num_sym"]
            if desc["soft_en"]:
                self.apr.ring.append(dict(number=desc["alloc_num"], first=self.announced & SEQ_MASK,
                                          res=res, size=desc["layers"] * desc["qm"]))
            self.announced += res
        assert len(self.apr.ring) - self.apr.head <= QUEUE_DEPTH

    def drive_ring(self):
        dut = self.dut
        numbers = firsts = counts = sizes = lead_last = lead_done = lead_part = 0
        for number, entry in enumerate(self.apr.ring[-QUEUE_DEPTH:]):
            slot = (len(self.apr.ring) - min(QUEUE_DEPTH, len(self.apr.ring)) + number) % QUEUE_DEPTH
            numbers |= entry["number"] << 8 * slot
            firsts |= entry["first"] << 20 * slot
            counts |= entry["res"] << 16 * slot
            sizes |= entry["size"] << 6 * slot
            # The first beat's last RE, whole REs and bytes left over
            lead_last |= ((entry["first"] + 15 // entry["size"]) & SEQ_MASK) << 20 * slot
            lead_done |= (16 // entry["size"]) << 4 * slot
            lead_part |= (16 % entry["size"]) << 6 * slot
        dut.ctrl_ingest_soft_numbers.value = numbers
        dut.ctrl_ingest_soft_first.value = firsts
        dut.ctrl_ingest_soft_res.value = counts
        dut.ctrl_ingest_soft_bytes.value = sizes
        dut.ctrl_ingest_soft_tail.value = len(self.apr.ring) % 32
        dut.ctrl_ingest_soft_lead_last.value = lead_last
        dut.ctrl_ingest_soft_lead_done.value = lead_done
        dut.ctrl_ingest_soft_lead_part.value = lead_part

    def apr_wait(self):
        """The oldest RE not released has its input settled and still lacks a priori bytes."""
        oldest = (self.seq_base + len(self.res)) & SEQ_MASK
        return (len(self.res) < len(self.model.res) and self.apr.soft_entry(oldest) is not None
                and oldest not in self.apr.outcome)

    def draw(self, name):
        knob = self.knobs[name]
        return bool(knob(self.cycle)) if callable(knob) else random.random() < knob

    async def run(self, descs, beats, max_cycles=20000, stop_after=None, first_tag=0, apr_beats=None):
        """Streams `beats` with `descs` pending and checks every cycle against the model."""
        dut = self.dut
        knobs = self.knobs
        pend = deque(((first_tag + number) % QUEUE_DEPTH, desc) for number, desc in enumerate(descs))
        model_pend = deque(pend)
        beats = deque(beats)
        self.soft_ring(descs)
        self.apr_beats.extend(apr_beats or [])
        current = None
        taken_now = 0
        for _ in range(max_cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1

            # Drive this cycle's inputs
            enable = knobs["enable"](self.cycle) if callable(knobs["enable"]) else knobs["enable"]
            if current is None and beats and self.draw("valid"):
                current = beats.popleft()
            dut.s_axis_tvalid.value = int(current is not None)
            if current is not None:
                dut.s_axis_tdata.value = current["data"]
                dut.s_axis_tuser.value = current["user"]
                dut.s_axis_tlast.value = int(current["last"])
            dut.ctrl_ingest_enable.value = int(enable)
            dut.ctrl_ingest_pend_valid.value = int(bool(pend))
            if pend:
                dut.ctrl_ingest_pend_tag.value = pend[0][0]
                dut.ctrl_ingest_pend_desc.value = hsd_pack.pack("desc_t", pend[0][1])
            assert len(pend) <= QUEUE_DEPTH
            dut.ctrl_ingest_pend_numbers.value = sum(
                desc["alloc_num"] << 8 * age for age, (_, desc) in enumerate(pend))
            dut.ctrl_ingest_pend_mask.value = (1 << len(pend)) - 1
            qr_ready = self.draw("qr_ready")
            rot_ready = self.draw("rot_ready")
            la_ready = self.draw("la_ready")
            dut.qr_ingest_ready.value = int(qr_ready)
            dut.rotate_ingest_ready.value = int(rot_ready)
            dut.la_ingest_ready.value = int(la_ready)
            taken_now = 0
            if knobs["dispatch"] and self.dispatch_queue and self.dispatch_queue[0][0] <= self.cycle:
                taken_now = 1
                self.sendable += self.dispatch_queue.popleft()[1]
            dut.dispatch_ingest_taken.value = taken_now
            sent = min(PACE_STEP, self.sendable) if knobs["egress"] else 0
            self.sendable -= sent
            dut.egress_ingest_bytes.value = sent
            stall = self.draw("stall")
            dut.egress_ingest_stall.value = int(stall)
            hold = bool(knobs["hold"]) and self.draw("hold")
            dut.ctrl_ingest_budget_hold.value = int(hold)
            if self.apr_current is None and self.apr_beats and self.draw("apr_valid"):
                self.apr_current = self.apr_beats.popleft()
            apr_item = self.apr_current
            dut.s_axis_apr_tvalid.value = int(apr_item is not None)
            dut.s_axis_apr_tdata.value = apr_item["data"] if apr_item else 0
            dut.s_axis_apr_tuser.value = apr_item["user"] if apr_item else 0
            dut.s_axis_apr_tlast.value = int(apr_item["last"]) if apr_item else 0
            self.drive_ring()

            await ReadOnly()
            model = self.model
            tready = int(dut.s_axis_tready.value)
            # The model erases REs when a beat decides them, ingest later, so the
            # time base is exact only while nothing was erased
            exact = not model.erased
            if exact:
                assert int(dut.ingest_now.value) == self.now, f"time base at cycle {self.cycle}"
                self.exact_cycles += 1
            else:
                # Both time bases follow the design once the model has lost step
                self.now = int(dut.ingest_now.value)
                self.offset = int(dut.stamp_offset_q.value)
            stamp_now = (self.now - self.offset) & TIME_MASK
            step = int(dut.ingest_now_step.value)
            apr_wait = self.apr_wait()
            self.apr_wait_cycles += int(apr_wait and exact)

            # A priori stream
            apr_ready = int(dut.s_axis_apr_tready.value)
            if apr_item is not None:
                taken = enable and self.apr.offer(apr_item, (self.seq_base + len(self.res)) & SEQ_MASK)
                assert apr_ready == int(taken), (
                    f"a priori tready {apr_ready} at cycle {self.cycle}, {taken} expected: "
                    f"oldest RE {len(self.res)}, pending {self.apr.pending()}, open {self.apr.open}")
                if apr_ready:
                    self.apr_current = None
                    self.apr_cycles.append(self.cycle)
            elif not self.apr.pending() or not enable:
                assert apr_ready == 0, f"a priori tready without a soft descriptor at cycle {self.cycle}"
            amisorder = int(dut.ingest_ctrl_err_amisorder.value)
            assert amisorder == int(self.apr_pulse_due), f"AMISORDER pulse at cycle {self.cycle}"
            self.apr_events["amisorder"] += amisorder
            self.amisorder_log.append((self.cycle, amisorder))
            self.apr_events["ashort"] += int(dut.ingest_ctrl_err_ashort.value)
            self.apr_events["anotlast"] += int(dut.ingest_ctrl_err_anotlast.value)

            # Admission: exact while a received vector is due, never without an allocation
            if model.expect_rx() and not model.erased:
                held_back = self.hold_before and not model.active["desc"]["unlimited"]
                # The first RE of a group waits until QR has taken every group handed to it
                waiting = len(model.groups) - len(self.groups)
                group_ok = model.active["sub"] != 0 or waiting == 0
                expect = int(enable and model.admit() and not self.stalled_take_before
                             and not held_back and group_ok)
                assert tready == expect, (
                    f"tready {tready} at cycle {self.cycle}: pending {model.pending}, "
                    f"bucket {model.bucket}, outstanding {model.outstanding}, "
                    f"stalled take before {self.stalled_take_before}, hold before {self.hold_before}, "
                    f"groups waiting for QR {waiting}")
            elif (model.active is not None and model.active["mode"] == "run"
                  and model.active["col"] is not None and not model.erased):
                # Channel columns are never held back
                assert tready == int(enable), f"column tready {tready} at cycle {self.cycle}"
            elif model.active is not None and model.active["mode"] in ("drop", "spent"):
                # A drop takes every beat, also past the allocation's last RE
                assert tready == int(enable), f"tready {tready} while dropping at cycle {self.cycle}"
            elif model.active is None and (not enable or not model_pend):
                assert tready == 0, f"tready without an allocation at cycle {self.cycle}"
            elif not enable:
                assert tready == 0

            # Handshakes
            rx_now = False
            if current is not None and tready:
                received = len(model.res) - model.erased
                model.accept(current, stamp_now, model_pend)
                current = None
                rx_now = len(model.res) - model.erased > received
                if rx_now:
                    self.rx_log.append((self.cycle, stall, model.res[-1]["tag"]["alloc"], stamp_now))
            if int(dut.ingest_qr_valid.value) and qr_ready:
                self.groups.append(hsd_pack.unpack("qr_in_t", dut.ingest_qr_group.value))
                self.qr_log.append(self.cycle)
            if int(dut.ingest_rotate_valid.value) and rot_ready:
                record = hsd_pack.unpack("rx_re_t", dut.ingest_rotate_re.value)
                self.res.append(record)
                self.res_cycles.append(self.cycle)
                self.release_offsets.append(self.offset)
                delay = random.randint(*knobs["dispatch_delay"])
                bytes_ = record["tag"]["cfg"]["layers"] * record["tag"]["cfg"]["qm"]
                self.dispatch_queue.append((self.cycle + delay, bytes_))
            if int(dut.ingest_la_valid.value) and la_ready:
                self.la_res.append(hsd_pack.unpack("rx_re_t", dut.ingest_la_re.value))
                self.la_cycles.append(self.cycle)
            if int(dut.ingest_ctrl_take.value):
                self.takes += 1
                pend.popleft()
            self.drops += int(dut.ingest_ctrl_err_misorder.value)
            self.shorts += int(dut.ingest_ctrl_err_short.value)
            self.notlasts += int(dut.ingest_ctrl_err_notlast.value)
            if int(dut.ingest_cap_valid.value):
                self.caps.append((int(dut.ingest_cap.value), int(dut.ingest_cap_seq.value)))

            # Counters of the note, applied after the cycle
            model.pending -= taken_now
            model.bucket = min(PACE_BYTES, model.bucket + PACE_STEP)
            model.outstanding -= sent
            assert model.pending >= 0 and model.outstanding >= 0
            self.max_pending = max(self.max_pending, model.pending)
            # A stalled cycle counts when it or the cycle before takes a received vector.
            # The block's time base stops for output stalls, ingest's own also while its
            # oldest RE waits for a priori bytes alone.
            advance = not stall or rx_now or self.rx_before
            stamp_advance = not (stall or apr_wait) or rx_now or self.rx_before
            if exact:
                assert step == int(advance), f"time step at cycle {self.cycle}"
            if step:
                self.now = (self.now + 1) & TIME_MASK
            if advance and not stamp_advance:
                self.offset = (self.offset + 1) & TIME_MASK
            self.apr_pulse_due = self.apr.tick()
            self.rx_before = rx_now
            self.stalled_take_before = rx_now and (stall or apr_wait)
            self.hold_before = hold

            if stop_after is not None and self.cycle >= stop_after:
                if current is not None:
                    beats.appendleft(current)
                if self.apr_current is not None:
                    self.apr_beats.appendleft(self.apr_current)
                    self.apr_current = None
                return beats
            if (not beats and current is None and len(self.res) == len(model.res)
                    and len(self.la_res) == len(self.la_expected())
                    and not self.apr_beats and self.apr_current is None
                    and len(self.groups) == len(model.groups)
                    and (not self.dispatch_queue or not knobs["dispatch"])
                    and (self.sendable == 0 or not knobs["egress"])):
                break
        else:
            raise AssertionError(f"stream did not drain: {len(beats)} beats left, "
                                 f"{len(self.res)} of {len(model.res)} REs")
        await self.idle(4)
        self.check()
        return beats

    async def idle(self, cycles):
        """Quiet cycles that still follow the time base."""
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.quiet()
            self.drive_ring()
            await ReadOnly()
            assert int(dut.ingest_now.value) == self.now
            assert int(dut.s_axis_tready.value) == 0
            # Events of the last beats taken leave from flops
            self.drops += int(dut.ingest_ctrl_err_misorder.value)
            self.shorts += int(dut.ingest_ctrl_err_short.value)
            self.notlasts += int(dut.ingest_ctrl_err_notlast.value)
            amisorder = int(dut.ingest_ctrl_err_amisorder.value)
            assert amisorder == int(self.apr_pulse_due), "AMISORDER pulse while idle"
            self.apr_events["amisorder"] += amisorder
            self.apr_pulse_due = self.apr.tick()
            self.now = (self.now + 1) & TIME_MASK
            self.rx_before = False
            self.stalled_take_before = False
            self.hold_before = False

    def join_apr(self):
        """The model's REs with the a priori outcome of every soft RE applied."""
        joined = []
        for number, want in enumerate(self.model.res):
            want = dict(want, tag=dict(want["tag"]))
            # The stamp moves onto the block's time base at release
            if want["tag"]["arrival"] is not None:
                want["tag"]["arrival"] = (want["tag"]["arrival"] + self.release_offsets[number]) & TIME_MASK
            if want["tag"]["cfg"]["soft_en"]:
                outcome = self.apr.outcome[(self.seq_base + number) & SEQ_MASK]
                tag = want["tag"]
                if outcome[0] == "erased":
                    tag["erased"] = 1
                elif not tag["erased"] and outcome[0] == "zapr":
                    tag["zapr"] = 1
                elif not tag["erased"]:
                    want["la"] = sum(byte << 8 * k for k, byte in enumerate(outcome[1]))
            joined.append(want)
        return joined

    def la_expected(self):
        """Indices into the rotation releases of the REs that the look-ahead unit must get."""
        return [number for number, record in enumerate(self.res) if takes_path(record)]

    def check_la(self):
        """The look-ahead unit got every soft RE of two or more layers, in order, as rotation got it."""
        expected = [self.res[number] for number in self.la_expected()]
        assert len(self.la_res) == len(expected), f"{len(self.la_res)} REs to the look-ahead, {len(expected)} expected"
        for number, (got, want) in enumerate(zip(self.la_res, expected)):
            assert got == want, f"look-ahead RE {number}: {got} != {want}"

    def check(self):
        self.check_la()
        model = self.model
        assert len(self.groups) == len(model.groups)
        for number, (got, want) in enumerate(zip(self.groups, model.groups)):
            assert got == want, f"group {number}: {got} != {want}"
        assert len(self.res) == len(model.res)
        last_arrival = None
        for number, (got, want) in enumerate(zip(self.res, self.join_apr())):
            got_tag = dict(got["tag"])
            want_tag = dict(want["tag"])
            if want_tag["erased"]:
                # Arrival of an erased RE is its admission, which only has to keep RE order,
                # and its group number is read only when it closes its group
                assert last_arrival is None or (got_tag["arrival"] - last_arrival) & TIME_MASK < 1 << 20, \
                    f"RE {number}: arrival {got_tag['arrival']} before {last_arrival}"
                want_tag["arrival"] = got_tag["arrival"]
                if not want_tag["last_in_group"]:
                    want_tag["grp"] = got_tag["grp"]
                assert got_tag == want_tag, f"erased RE {number}: {got_tag} != {want_tag}"
            else:
                assert got == want, f"RE {number}: {got} != {want}"
            last_arrival = got_tag["arrival"]
        assert self.drops == model.drops, f"{self.drops} misorder pulses, {model.drops} expected"
        assert self.shorts == model.shorts, f"{self.shorts} short pulses, {model.shorts} expected"
        assert self.notlasts == model.notlasts, \
            f"{self.notlasts} missing-tlast pulses, {model.notlasts} expected"
        assert self.caps == model.caps, f"cap broadcasts {self.caps[:8]}, expected {model.caps[:8]}"
        assert self.apr_events == dict(amisorder=self.apr.amisorder, ashort=self.apr.ashort,
                                       anotlast=self.apr.anotlast), \
            f"a priori events {self.apr_events}"

    def check_complete(self, descs, first_tag=0):
        """Every allocation left its announced RE count in index order, last_in_alloc on the last."""
        for number, desc in enumerate(descs):
            tags = [record["tag"] for record in self.res if record["tag"]["alloc"] == first_tag + number]
            count = 12 * desc["num_prb"] * desc["num_sym"]
            assert [tag["index"] for tag in tags] == list(range(count)), f"allocation {number}"
            assert [tag["last_in_alloc"] for tag in tags] == [0] * (count - 1) + [1]


def takes_path(record):
    cfg = record["tag"]["cfg"]
    return bool(cfg["soft_en"]) and cfg["layers"] >= 2


async def bench(dut, seed):
    random.seed(seed)
    tb = Bench(dut)
    await tb.reset()
    await tb.idle(20)
    return tb


MIXED = [
    make_desc(layers=4, qm=8, group=4, num_prb=2, num_sym=2, cap=64, alloc_num=3),
    make_desc(layers=2, qm=6, group=12, num_prb=1, num_sym=1, unlimited=1, alloc_num=200),
    make_desc(layers=1, qm=2, group=6, num_prb=1, num_sym=2, avg=1, cap=1, alloc_num=7,
              order_mode=1, stat_en=0, frac=3),
    make_desc(layers=3, qm=4, group=4, num_prb=1, num_sym=3, cap=500, alloc_num=0),
    make_desc(layers=4, qm=2, group=12, num_prb=2, num_sym=1, cap=300, alloc_num=255),
]


@cocotb.test()
async def parse_and_tag(dut):
    tb = await bench(dut, 1)
    beats = [item for desc in MIXED for item in alloc_stream(desc)]
    await tb.run(MIXED, beats)
    assert tb.takes == len(MIXED)
    assert tb.drops == 0


@cocotb.test()
async def random_backpressure(dut):
    tb = await bench(dut, 2)
    tb.knobs.update(valid=0.7, qr_ready=0.3, rot_ready=0.5, stall=0.2, dispatch_delay=(1, 40))
    descs = []
    for number in range(12):
        layers = random.randint(1, 4)
        avg = random.randint(layers, 64)
        descs.append(make_desc(layers=layers, qm=random.choice([2, 4, 6, 8]),
                               group=random.choice([4, 6, 12]), num_prb=random.randint(1, 3),
                               num_sym=random.randint(1, 3), avg=avg,
                               cap=random.randint(avg, 512), unlimited=random.getrandbits(1),
                               order_mode=random.getrandbits(1), alloc_num=number * 17))
    beats = [item for desc in descs for item in alloc_stream(desc)]
    await tb.run(descs, beats, max_cycles=60000)
    assert tb.drops == 0


@cocotb.test()
async def pending_limit(dut):
    tb = await bench(dut, 3)
    desc = make_desc(layers=1, qm=2, group=12, num_prb=6, num_sym=1, alloc_num=9)
    tb.knobs.update(dispatch=False)
    rest = await tb.run([desc], alloc_stream(desc), stop_after=tb.cycle + 200)
    assert tb.model.pending == PENDING_MAX and tb.max_pending == PENDING_MAX
    assert len(tb.model.res) == PENDING_MAX
    tb.knobs.update(dispatch=True)
    await tb.run([], rest)
    assert len(tb.res) == 72


@cocotb.test()
async def pacing_bucket(dut):
    tb = await bench(dut, 4)
    desc = make_desc(layers=4, qm=8, group=12, num_prb=8, num_sym=1, cap=512, alloc_num=4)
    start = tb.cycle
    await tb.run([desc], alloc_stream(desc))
    # No window of REs takes more than a full bucket plus 16 bytes a cycle
    arrivals = [record["tag"]["arrival"] for record in tb.res]
    for first in range(len(arrivals)):
        for last in range(first, len(arrivals)):
            window = arrivals[last] - arrivals[first] + 1
            assert (last - first + 1) * 32 <= PACE_BYTES + PACE_STEP * window
    # and with the sink always ready the bucket is the only limit
    spent = tb.cycle - start
    assert spent <= (96 * 32 - PACE_BYTES) // PACE_STEP + 40, spent


@cocotb.test()
async def outstanding_limit(dut):
    tb = await bench(dut, 5)
    small = make_desc(layers=4, qm=8, group=4, num_prb=4, num_sym=1, avg=8, cap=8, alloc_num=1)
    tb.knobs.update(egress=False)
    rest = await tb.run([small], alloc_stream(small), stop_after=tb.cycle + 300)
    # 64 x 8 = 512 bytes at 32 bytes an RE
    assert tb.model.outstanding == 512 and len(tb.model.res) == 16
    tb.knobs.update(egress=True)
    await tb.run([], rest)
    unlimited = make_desc(layers=4, qm=8, group=12, num_prb=3, num_sym=2, unlimited=1,
                          avg=4, cap=4, alloc_num=2)
    tb.knobs.update(egress=False, rot_ready=1.0)
    await tb.run([unlimited], alloc_stream(unlimited), first_tag=1)
    assert tb.model.outstanding == 72 * 32


@cocotb.test()
async def group_waits_for_qr(dut):
    """Rank-1 QPSK groups of 4 arrive in 5 beats, and QR takes one group every 16 cycles. Each group's first
    received vector is taken only after QR has taken the group before it, so no group waits for QR for more
    than 15 cycles, while the columns of the next group are taken at once."""
    tb = await bench(dut, 14)
    desc = make_desc(layers=1, qm=2, group=4, num_prb=3, num_sym=1, avg=1, cap=1, alloc_num=6, order_mode=2)
    # QR is ready again 16 cycles after each take
    tb.knobs.update(qr_ready=lambda cycle: not tb.qr_log or cycle - tb.qr_log[-1] >= 16)
    await tb.run([desc], alloc_stream(desc))
    pilots = [entry[0] for entry in tb.rx_log[::desc["group"]]]
    assert len(pilots) == len(tb.qr_log) == 9
    for number, (pilot, taken) in enumerate(zip(pilots, tb.qr_log)):
        assert pilot < taken <= pilot + 15, f"group {number}: first RE at {pilot}, taken by QR at {taken}"
        if number:
            assert pilot > tb.qr_log[number - 1], f"group {number} taken before QR took the group ahead"
    # QR finds the first group idle and takes it at once. From the third group on, the source is always ahead
    # and each first RE comes in the cycle after the take before it.
    assert tb.qr_log[0] == pilots[0] + 1
    assert [pilot - taken for pilot, taken in zip(pilots[2:], tb.qr_log[1:])] == [1] * 7


@cocotb.test()
async def drop_until_flag(dut):
    tb = await bench(dut, 6)
    desc = make_desc(layers=2, qm=4, group=6, num_prb=1, num_sym=2, alloc_num=42)
    junk = [beat(0, 0), beat(KIND_RX, 0, upper=5), beat(1, 3), beat(0, 0, upper=42),
            beat(7, 15)]
    await tb.run([desc], junk + alloc_stream(desc))
    assert tb.drops == len(junk)
    assert tb.takes == 1


@cocotb.test()
async def alloc_number_mismatch(dut):
    tb = await bench(dut, 7)
    wrong = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=1, alloc_num=41)
    right = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=1, alloc_num=42)
    stray = alloc_stream(wrong)
    await tb.run([right], stray + alloc_stream(right))
    assert tb.drops == len(stray)
    assert len(tb.res) == 12
    assert tb.res[0]["tag"]["alloc"] == 0


@cocotb.test()
async def misorder_inside(dut):
    tb = await bench(dut, 8)
    desc = make_desc(layers=3, qm=6, group=4, num_prb=1, num_sym=2, alloc_num=11)
    beats = alloc_stream(desc)
    # A stray column 0 drops the rest of symbol 0, the others fall inside the drop
    extras = {2: beat(0, 0), 5: beat(KIND_RX, 1), 9: beat(3, 0), 14: beat(0, 0),
              20: beat(5, 1), 21: beat(2, 0)}
    stream = []
    for position, item in enumerate(beats):
        if position in extras:
            stream.append(extras[position])
        stream.append(item)
    await tb.run([desc], stream)
    tb.check_complete([desc])
    assert tb.drops == find(stream, 0, 1) - 2
    assert [record["tag"]["erased"] for record in tb.res] == [1] * 12 + [0] * 12


def find(beats, kind, sym, nth=0):
    """Position of the nth beat of a kind in a symbol."""
    return [number for number, item in enumerate(beats)
            if item["user"] & 7 == kind and (item["user"] >> 3) & 15 == sym][nth]


def erased_indices(tb, alloc=0):
    return [record["tag"]["index"] for record in tb.res
            if record["tag"]["erased"] and record["tag"]["alloc"] == alloc]


@cocotb.test()
async def lost_rx_beat(dut):
    tb = await bench(dut, 11)
    tb.knobs.update(valid=0.8, rot_ready=0.7)
    desc = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=3, alloc_num=12)
    beats = alloc_stream(desc)
    del beats[find(beats, KIND_RX, 0, 5)]
    await tb.run([desc], beats)
    tb.check_complete([desc])
    # REs 5 and 6 take the next two vectors, column 0 of group 2 is the first misordered beat
    assert erased_indices(tb) == [7, 8, 9, 10, 11]
    assert tb.res[7]["tag"]["last_in_group"] == 1
    assert not any(tb.res[index]["tag"]["last_in_group"] for index in range(8, 12))
    assert tb.drops == 6 and tb.shorts == 0 and tb.notlasts == 0
    assert len(tb.groups) == 8 and tb.res[12]["tag"]["grp"] == 2


@cocotb.test()
async def surplus_beat(dut):
    tb = await bench(dut, 12)
    first = make_desc(layers=3, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=40)
    second = make_desc(layers=2, qm=2, group=6, num_prb=1, num_sym=1, alloc_num=41)
    beats = alloc_stream(first)
    extra = find(beats, KIND_RX, 1, 4)
    beats.insert(extra, dict(beats[extra]))
    await tb.run([first, second], beats + alloc_stream(second))
    tb.check_complete([first, second])
    # The surplus pushes RE 19's vector onto column 0 of the last group, whose REs are erased
    assert erased_indices(tb) == [20, 21, 22, 23]
    assert not any(record["tag"]["last_in_group"] for record in tb.res[20:24])
    assert tb.drops == 8 and tb.takes == 2
    assert not erased_indices(tb, 1)


@cocotb.test()
async def drop_to_allocation_end(dut):
    """A drop that runs to the end of the last symbol leaves the allocation open. Every later beat is
    taken and dropped as one event, also with nothing pending, until a flagged beat closes the
    allocation with no event of its own and is then handled as a first beat."""
    tb = await bench(dut, 28)
    # Column 1 is lost, so the first received vector is misordered, and twelve column beats follow
    lost = make_desc(layers=2, qm=4, group=12, num_prb=1, num_sym=1, alloc_num=30)
    beats = alloc_stream(lost)
    del beats[1]
    surplus = [beat(1 + number % 3, 0) for number in range(12)]
    await tb.run([lost], beats + surplus)
    tb.check_complete([lost])
    assert erased_indices(tb) == list(range(12))
    assert tb.drops == 24 and tb.takes == 1

    # Still open with nothing pending, and held while ENABLE is 0
    await tb.run([], [beat(KIND_RX, 0, upper=7, last=True), beat(5, 9), beat(0, 1)], max_cycles=100)
    assert tb.drops == 27
    tb.knobs.update(enable=False)
    rest = await tb.run([], [beat(2, 0)], stop_after=tb.cycle + 20)
    assert len(rest) == 1 and tb.drops == 27
    tb.knobs.update(enable=True)
    after = make_desc(layers=1, qm=2, group=6, num_prb=1, num_sym=1, alloc_num=31)
    await tb.run([after], list(rest) + alloc_stream(after), first_tag=1)
    tb.check_complete([lost, after])
    assert not erased_indices(tb, 1)
    assert tb.drops == 28 and tb.takes == 2

    # With the next descriptor pending, beats after the erasure are still dropped one event each
    wide = make_desc(layers=3, qm=6, group=4, num_prb=1, num_sym=2, alloc_num=32)
    following = make_desc(layers=2, qm=2, group=4, num_prb=1, num_sym=1, alloc_num=33)
    beats = alloc_stream(wide)
    bad = find(beats, KIND_RX, 1, 5)
    beats[bad]["user"] ^= 2
    start = len(tb.res)
    rest = await tb.run([wide, following], beats, stop_after=tb.cycle + 150, first_tag=2)
    assert not rest and len(tb.model.res) == start + 24
    late = [beat(0, 1), beat(KIND_RX, 1, last=True)]
    await tb.run([following], late + alloc_stream(following), first_tag=3)
    tb.check_complete([wide, following], first_tag=2)
    assert erased_indices(tb, 2) == list(range(17, 24)) and not erased_indices(tb, 3)
    assert tb.drops == 28 + len(beats) - bad + len(late) and tb.takes == 4

    # A flagged beat that matches nothing closes the allocation as one event, and nothing is open after it
    cut = make_desc(layers=2, qm=4, group=6, num_prb=1, num_sym=2, alloc_num=34)
    beats = alloc_stream(cut)
    bad = find(beats, 1, 1, 1)
    beats[bad]["user"] ^= 1
    stray = [beat(0, 0, first=True, upper=99), beat(KIND_RX, 0)]
    before = tb.drops
    rest = await tb.run([cut], beats + stray, stop_after=tb.cycle + 300, first_tag=4)
    assert list(rest) == stray[1:], "a beat was taken with no allocation open and nothing pending"
    assert tb.drops - before == len(beats) - bad + 1
    assert erased_indices(tb, 4) == list(range(18, 24))

    # Reset ends a kept drop. The waiting beat is dropped, then the allocation runs to a drop again
    beats = alloc_stream(cut)
    bad = find(beats, KIND_RX, 1, 0)
    beats[bad]["user"] ^= 4
    rest = await tb.run([cut], list(rest) + beats + [beat(1, 1)], stop_after=tb.cycle + 300, first_tag=5)
    assert not rest and tb.model.active == dict(mode="spent")
    await tb.reset(cycles=2)
    rest = await tb.run([], [beat(2, 0)], stop_after=tb.cycle + 20)
    assert len(rest) == 1 and tb.drops == 0


@cocotb.test()
async def early_tlast(dut):
    tb = await bench(dut, 13)
    desc = make_desc(layers=2, qm=4, group=4, num_prb=2, num_sym=2, alloc_num=13)
    beats = alloc_stream(desc)
    cut = find(beats, KIND_RX, 0, 9)
    beats[cut]["last"] = True
    del beats[cut + 1:find(beats, 0, 1)]
    await tb.run([desc], beats)
    tb.check_complete([desc])
    assert erased_indices(tb) == list(range(10, 24))
    assert [record["tag"]["last_in_group"] for record in tb.res[10:24]] == [0, 1] + [0] * 12
    assert tb.shorts == 1 and tb.drops == 0 and tb.notlasts == 0
    assert len(tb.groups) == 9 and tb.res[24]["tag"]["grp"] == 3


@cocotb.test()
async def early_tlast_column(dut):
    tb = await bench(dut, 14)
    tb.knobs.update(qr_ready=0.5)
    # tlast on column 0 of two: the group never reaches QR
    partial = make_desc(layers=2, qm=4, group=6, num_prb=1, num_sym=2, alloc_num=14)
    # tlast on the last column: the group reaches QR and its last erased RE closes it
    whole = make_desc(layers=2, qm=2, group=4, num_prb=1, num_sym=1, alloc_num=15)
    beats = alloc_stream(partial)
    cut = find(beats, 0, 1, 1)
    beats[cut]["last"] = True
    del beats[cut + 1:]
    tail = alloc_stream(whole)
    cut = find(tail, 1, 0, 1)
    tail[cut]["last"] = True
    del tail[cut + 1:]
    await tb.run([partial, whole], beats + tail)
    tb.check_complete([partial, whole])
    assert erased_indices(tb, 0) == [18, 19, 20, 21, 22, 23]
    assert not any(record["tag"]["last_in_group"] for record in tb.res[18:24])
    assert erased_indices(tb, 1) == list(range(4, 12))
    assert [record["tag"]["last_in_group"] for record in tb.res[28:36]] == [0, 0, 0, 1] + [0] * 4
    assert tb.shorts == 2 and tb.drops == 0
    # Three groups of the first allocation and two of the second reached QR
    assert [group["grp"] for group in tb.groups] == [0, 1, 2, 3, 4]
    assert tb.groups[3]["pilot"] == tb.res[24]["y"] and tb.groups[3]["qm"] == 2
    # The second group's first RE is erased, so its pilot is zero
    assert tb.groups[4]["pilot"] == hsd_pack.zero("ant_vec_t")
    assert tb.res[24]["tag"]["grp"] == 3 and tb.res[31]["tag"]["grp"] == 4


@cocotb.test()
async def missing_tlast(dut):
    tb = await bench(dut, 15)
    desc = make_desc(layers=4, qm=6, group=12, num_prb=1, num_sym=3, alloc_num=16)
    beats = alloc_stream(desc)
    beats[find(beats, KIND_RX, 1, 11)]["last"] = False
    await tb.run([desc], beats)
    tb.check_complete([desc])
    assert not erased_indices(tb)
    assert tb.notlasts == 1 and tb.shorts == 0 and tb.drops == 0


@cocotb.test()
async def wrong_kind(dut):
    tb = await bench(dut, 16)
    desc = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=17)
    beats = alloc_stream(desc)
    bad = find(beats, KIND_RX, 0, 2)
    beats[bad]["user"] = (beats[bad]["user"] & ~7) | 6
    await tb.run([desc], beats)
    tb.check_complete([desc])
    assert erased_indices(tb) == list(range(2, 12))
    assert tb.res[3]["tag"]["last_in_group"] == 1
    assert tb.drops == find(beats, 0, 1) - bad


@cocotb.test()
async def wrong_symbol(dut):
    tb = await bench(dut, 17)
    desc = make_desc(layers=1, qm=8, group=6, num_prb=1, num_sym=3, alloc_num=18)
    beats = alloc_stream(desc)
    bad = find(beats, KIND_RX, 0, 6)
    beats[bad]["user"] = (beats[bad]["user"] & ~(15 << 3)) | 2 << 3
    # Column 0 of the symbol being dropped does not end the drop
    beats.insert(bad + 1, beat(0, 0))
    await tb.run([desc], beats)
    tb.check_complete([desc])
    assert erased_indices(tb) == list(range(6, 12))
    assert tb.drops == find(beats, 0, 1) - bad


@cocotb.test()
async def flag_inside(dut):
    tb = await bench(dut, 18)
    tb.knobs.update(valid=0.6, rot_ready=0.6, dispatch_delay=(1, 20))
    cut_short = make_desc(layers=4, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=20)
    dropping = make_desc(layers=2, qm=2, group=6, num_prb=1, num_sym=3, alloc_num=21)
    clean = make_desc(layers=3, qm=6, group=12, num_prb=1, num_sym=1, alloc_num=22)
    first = alloc_stream(cut_short)
    del first[find(first, KIND_RX, 1, 2) + 1:]
    second = alloc_stream(dropping)
    bad = find(second, 1, 0)
    second[bad]["user"] |= 3 << 3
    del second[find(second, KIND_RX, 0, 9):]
    await tb.run([cut_short, dropping, clean], first + second + alloc_stream(clean))
    tb.check_complete([cut_short, dropping, clean])
    assert erased_indices(tb, 0) == list(range(15, 24))
    assert tb.res[15]["tag"]["last_in_group"] == 1
    assert erased_indices(tb, 1) == list(range(0, 36))
    assert not erased_indices(tb, 2)
    # One event for the flag in the running allocation, one per beat dropped in the other
    assert tb.drops == 1 + len(second) - bad
    assert tb.takes == 3


@cocotb.test()
async def lost_column(dut):
    tb = await bench(dut, 19)
    desc = make_desc(layers=3, qm=4, group=6, num_prb=1, num_sym=2, alloc_num=23)
    beats = alloc_stream(desc)
    del beats[find(beats, 1, 0, 1)]
    await tb.run([desc], beats)
    tb.check_complete([desc])
    assert erased_indices(tb) == list(range(6, 12))
    assert not any(record["tag"]["last_in_group"] for record in tb.res[6:12])
    assert [group["grp"] for group in tb.groups] == [0, 1, 2]
    assert tb.res[12]["tag"]["grp"] == 1 and tb.res[17]["tag"]["last_in_group"] == 1


@cocotb.test()
async def erasures_are_admitted(dut):
    tb = await bench(dut, 20)
    # Pending REs: a symbol of 72 erased REs stops at the limit while nothing is dispatched
    desc = make_desc(layers=1, qm=2, group=12, num_prb=6, num_sym=2, alloc_num=24)
    beats = alloc_stream(desc)
    bad = find(beats, KIND_RX, 0, 0)
    beats[bad]["user"] = (beats[bad]["user"] & ~7) | 5
    tb.knobs.update(dispatch=False)
    rest = await tb.run([desc], beats, stop_after=tb.cycle + 300)
    assert len(tb.res) == PENDING_MAX and all(record["tag"]["erased"] for record in tb.res)
    tb.knobs.update(dispatch=True)
    await tb.run([], rest)
    tb.check_complete([desc])
    # Outstanding bytes: 64 x 8 bytes hold 16 REs of 32 bytes, erased ones included
    small = make_desc(layers=4, qm=8, group=4, num_prb=4, num_sym=1, avg=8, cap=8, alloc_num=25)
    beats = alloc_stream(small)
    cut = find(beats, KIND_RX, 0, 2)
    beats[cut]["last"] = True
    del beats[cut + 1:]
    tb.knobs.update(egress=False)
    start = len(tb.res)
    rest = await tb.run([small], beats, stop_after=tb.cycle + 300, first_tag=1)
    assert len(tb.res) - start == 16 and tb.res[-1]["tag"]["erased"]
    tb.knobs.update(egress=True)
    await tb.run([], rest)
    # Pacing: erased REs take from the bucket like received ones
    paced = make_desc(layers=4, qm=8, group=12, num_prb=8, num_sym=1, cap=512, alloc_num=26)
    beats = alloc_stream(paced)
    cut = find(beats, KIND_RX, 0, 0)
    beats[cut]["last"] = True
    del beats[cut + 1:]
    start = len(tb.res)
    await tb.run([paced], beats, first_tag=2)
    arrivals = [record["tag"]["arrival"] for record in tb.res[start:]]
    assert len(arrivals) == 96 and sum(record["tag"]["erased"] for record in tb.res[start:]) == 95
    for first in range(len(arrivals)):
        for last in range(first, len(arrivals)):
            window = arrivals[last] - arrivals[first] + 1
            assert (last - first + 1) * 32 <= PACE_BYTES + PACE_STEP * window
    assert arrivals[-1] - arrivals[0] >= (96 * 32 - PACE_BYTES) // PACE_STEP - 1


@cocotb.test()
async def random_stream_errors(dut):
    tb = await bench(dut, 21)
    tb.knobs.update(valid=0.8, qr_ready=0.5, rot_ready=0.7, stall=0.1, dispatch_delay=(1, 30))
    descs = []
    beats = []
    for number in range(14):
        layers = random.randint(1, 4)
        avg = random.randint(layers, 64)
        desc = make_desc(layers=layers, qm=random.choice([2, 4, 6, 8]),
                         group=random.choice([4, 6, 12]), num_prb=random.randint(1, 2),
                         num_sym=random.randint(1, 4), avg=avg, cap=random.randint(avg, 512),
                         unlimited=random.getrandbits(1), alloc_num=number * 13 + 1)
        stream = alloc_stream(desc)
        for _ in range(random.randint(0, 3)):
            where = random.randrange(1, len(stream))
            fault = random.choice(["lose", "repeat", "tlast", "kind", "symbol"])
            if fault == "lose":
                del stream[where]
            elif fault == "repeat":
                stream.insert(where, dict(stream[where]))
            elif fault == "tlast":
                stream[where] = dict(stream[where], last=not stream[where]["last"])
            elif fault == "kind":
                stream[where] = dict(stream[where], user=stream[where]["user"] ^ random.randint(1, 7))
            else:
                stream[where] = dict(stream[where], user=stream[where]["user"] ^ random.randint(1, 15) << 3)
        descs.append(desc)
        beats += stream
    closing = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=1, alloc_num=250)
    await tb.run(descs + [closing], beats + alloc_stream(closing), max_cycles=80000)
    tb.check_complete(descs + [closing])
    assert tb.drops and tb.shorts and tb.model.erased


@cocotb.test()
async def enable_gates_ready(dut):
    tb = await bench(dut, 9)
    desc = make_desc(layers=2, qm=2, group=4, num_prb=2, num_sym=1, alloc_num=5)
    tb.knobs.update(enable=False)
    rest = await tb.run([desc], alloc_stream(desc), stop_after=tb.cycle + 30)
    assert not tb.res and tb.takes == 0
    tb.knobs.update(enable=True)
    rest = await tb.run([desc], rest, stop_after=tb.cycle + 20)
    tb.knobs.update(enable=False)
    taken = len(tb.model.res)
    rest = await tb.run([], rest, stop_after=tb.cycle + 30)
    assert len(tb.model.res) == taken
    tb.knobs.update(enable=True)
    await tb.run([], rest)
    assert len(tb.res) == 24


@cocotb.test()
async def reset_mid_allocation(dut):
    tb = await bench(dut, 10)
    tb.knobs.update(stall=0.3, rot_ready=0.6)
    first = make_desc(layers=4, qm=4, group=4, num_prb=2, num_sym=2, alloc_num=1)
    rest = await tb.run([first], alloc_stream(first), stop_after=tb.cycle + 60)
    assert tb.model.active is not None and tb.model.res
    await tb.reset(cycles=2)
    # The interrupted allocation's tail is dropped, then a new one starts
    second = make_desc(layers=2, qm=6, group=6, num_prb=1, num_sym=1, alloc_num=2)
    await tb.run([second], list(rest) + alloc_stream(second))
    assert tb.drops == len(rest)
    assert tb.res[0]["tag"]["seq"] == 0 and tb.res[0]["tag"]["grp"] == 0
    assert tb.res[0]["tag"]["arrival"] < 100
    # A beat in the first cycle after release waits for a descriptor, then starts
    await tb.reset(cycles=2)
    third = make_desc(layers=1, qm=2, group=12, num_prb=1, num_sym=1, alloc_num=3)
    await tb.run([third], alloc_stream(third))
    assert len(tb.res) == 12


def check_skipped(tb, alloc, desc):
    """A skipped allocation left every RE erased, in order, with none closing a group."""
    tags = [record["tag"] for record in tb.res if record["tag"]["alloc"] == alloc]
    count = 12 * desc["num_prb"] * desc["num_sym"]
    assert len(tags) == count and all(tag["erased"] for tag in tags), f"allocation {alloc}"
    assert not any(tag["last_in_group"] for tag in tags)
    assert [tag["last_in_alloc"] for tag in tags] == [0] * (count - 1) + [1]


@cocotb.test()
async def skip_one(dut):
    tb = await bench(dut, 22)
    tb.knobs.update(valid=0.7, rot_ready=0.6, dispatch_delay=(1, 20))
    lost = make_desc(layers=3, qm=4, group=6, num_prb=1, num_sym=2, cap=200, alloc_num=60)
    kept = make_desc(layers=2, qm=6, group=4, num_prb=1, num_sym=2, cap=100, alloc_num=61)
    after = make_desc(layers=1, qm=2, group=12, num_prb=1, num_sym=1, cap=50, alloc_num=62)
    await tb.run([lost, kept, after], alloc_stream(kept) + alloc_stream(after))
    tb.check_complete([lost, kept, after])
    check_skipped(tb, 0, lost)
    assert not erased_indices(tb, 1) and not erased_indices(tb, 2)
    assert tb.drops == 1 and tb.model.skips == 1 and tb.takes == 3
    # Only allocations that start broadcast their cap, each to the REs tagged before it
    assert tb.caps == [(100, 24), (50, 48)]
    # The skipped REs leave first, then the matching allocation from its own first RE
    assert [record["tag"]["alloc"] for record in tb.res] == [0] * 24 + [1] * 24 + [2] * 12
    assert [record["tag"]["seq"] for record in tb.res] == list(range(60))


@cocotb.test()
async def skip_several(dut):
    tb = await bench(dut, 23)
    tb.knobs.update(valid=0.8, rot_ready=0.7, stall=0.1, dispatch_delay=(1, 30))
    cut = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=70)
    gone = [make_desc(layers=4, qm=8, group=12, num_prb=2, num_sym=1, cap=300, alloc_num=71),
            make_desc(layers=1, qm=2, group=6, num_prb=1, num_sym=3, unlimited=1, alloc_num=72)]
    kept = make_desc(layers=3, qm=6, group=6, num_prb=1, num_sym=1, alloc_num=73)
    # The first allocation is cut inside symbol 0, and its flagged successor is lost with
    # the one after it, so the next flagged beat closes one allocation and skips two
    first = alloc_stream(cut)
    del first[find(first, KIND_RX, 0, 7):]
    descs = [cut] + gone + [kept]
    await tb.run(descs, first + alloc_stream(kept))
    tb.check_complete(descs)
    assert erased_indices(tb, 0) == list(range(7, 24))
    check_skipped(tb, 1, gone[0])
    check_skipped(tb, 2, gone[1])
    assert not erased_indices(tb, 3)
    assert tb.drops == 3 and tb.model.skips == 2 and tb.takes == 4
    assert tb.caps == [(cut["cap"], 0), (kept["cap"], 84)]

    # With two pending descriptors of one number, the older one is matched
    twins = [make_desc(num_prb=1, num_sym=1, alloc_num=80),
             make_desc(layers=2, num_prb=1, num_sym=1, alloc_num=81),
             make_desc(layers=1, qm=2, num_prb=1, num_sym=1, alloc_num=82),
             make_desc(layers=3, num_prb=1, num_sym=1, alloc_num=81)]
    start = len(tb.res)
    await tb.run(twins, alloc_stream(twins[1]) + alloc_stream(twins[2])
                 + alloc_stream(twins[3]), first_tag=4)
    tags = [record["tag"] for record in tb.res[start:]]
    assert [tag["alloc"] for tag in tags] == [4] * 12 + [5] * 12 + [6] * 12 + [7] * 12
    assert [tag["erased"] for tag in tags] == [1] * 12 + [0] * 36
    assert tb.model.skips == 3


@cocotb.test()
async def skip_no_match(dut):
    tb = await bench(dut, 24)
    descs = [make_desc(num_prb=1, num_sym=1, alloc_num=number) for number in (90, 91, 92)]
    stray = alloc_stream(make_desc(layers=2, num_prb=1, num_sym=1, alloc_num=93))
    # The stray allocation is dropped beat by beat, the pending ones run in order
    await tb.run(descs, stray + [item for desc in descs for item in alloc_stream(desc)])
    tb.check_complete(descs)
    assert not tb.model.erased and tb.model.skips == 0
    assert tb.drops == len(stray) and tb.takes == 3


@cocotb.test()
async def skip_not_needed(dut):
    tb = await bench(dut, 25)
    tb.knobs.update(valid=0.7, qr_ready=0.5)
    # The oldest descriptor matches even though a younger one has its number too
    descs = [make_desc(layers=2, num_prb=1, num_sym=2, alloc_num=100),
             make_desc(layers=4, num_prb=1, num_sym=1, alloc_num=101),
             make_desc(layers=1, num_prb=2, num_sym=1, alloc_num=100)]
    await tb.run(descs, [item for desc in descs for item in alloc_stream(desc)])
    tb.check_complete(descs)
    assert not tb.model.erased and tb.drops == 0 and tb.takes == 3
    assert [record["tag"]["alloc"] for record in tb.res] == [0] * 24 + [1] * 12 + [2] * 24


@cocotb.test()
async def reset_while_skipping(dut):
    tb = await bench(dut, 26)
    # One skip of 432 REs paced at 2 bytes each, so the reset lands inside its erasure
    lost = make_desc(layers=1, qm=2, group=12, num_prb=12, num_sym=3, alloc_num=110)
    kept = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=1, alloc_num=111)
    rest = await tb.run([lost, kept], alloc_stream(kept), stop_after=tb.cycle + 80)
    assert tb.res, "no erased RE left before the reset"
    assert len(tb.model.res) == 12 * 12 * 3 and tb.model.skips == 1
    assert len(tb.res) < len(tb.model.res)
    for index, record in enumerate(tb.res):
        assert record["tag"]["erased"] and record["tag"]["alloc"] == 0
        assert record["tag"]["index"] == index and record["tag"]["seq"] == index
    assert tb.drops == 1 and tb.takes == 1
    await tb.reset(cycles=2)
    # The held beat and the erasure are gone; the rest of the stream is dropped until
    # a new descriptor's first beat
    fresh = make_desc(layers=3, qm=6, group=6, num_prb=1, num_sym=1, alloc_num=111)
    await tb.run([fresh], list(rest) + alloc_stream(fresh))
    tb.check_complete([fresh])
    assert tb.drops == len(rest) and not tb.model.erased
    assert tb.res[0]["tag"]["seq"] == 0 and tb.res[0]["tag"]["cfg"]["layers"] == 3


@cocotb.test()
async def close_no_match(dut):
    tb = await bench(dut, 27)
    # The source stays valid, so a beat left waiting at a stop is offered again at once
    tb.knobs.update(rot_ready=0.7, dispatch_delay=(1, 10))

    # A close with nothing else pending drops its beat at once, and the beats behind it
    # wait until a descriptor of their number is pushed, then are dropped up to the next flag
    opened = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=40)
    late = make_desc(layers=2, qm=4, group=6, num_prb=1, num_sym=1, alloc_num=41)
    cut = alloc_stream(opened)
    del cut[find(cut, KIND_RX, 0, 5) + 1:]
    stale = alloc_stream(late)
    rest = await tb.run([opened], cut + stale + alloc_stream(late), stop_after=tb.cycle + 300)
    assert len(rest) == 2 * len(stale) - 1, "a stale beat was taken with nothing pending"
    assert tb.drops == tb.model.drops == 2
    assert erased_indices(tb, 0) == list(range(6, 24))
    await tb.run([late], rest, first_tag=1)
    tb.check_complete([opened, late])
    assert not erased_indices(tb, 1)
    assert tb.drops == 2 + len(stale) - 1 and tb.takes == 2

    # A descriptor of the closing beat's number pushed during the erasure does not take it
    wide = make_desc(layers=1, qm=2, group=12, num_prb=4, num_sym=3, alloc_num=50)
    waiting = make_desc(layers=3, qm=4, group=6, num_prb=1, num_sym=1, alloc_num=52)
    pushed = make_desc(layers=2, qm=6, group=4, num_prb=1, num_sym=1, alloc_num=51)
    cut = alloc_stream(wide)
    del cut[find(cut, KIND_RX, 0, 3) + 1:]
    stray = alloc_stream(pushed)
    start = len(tb.res)
    rest = await tb.run([wide, waiting], cut + stray + alloc_stream(waiting) + alloc_stream(pushed),
                        stop_after=tb.cycle + 40, first_tag=2)
    assert tb.model.drops == 2 + len(stale) - 1 + 2
    assert len(tb.res) < len(tb.model.res), "the erasure ended before the push"
    await tb.run([waiting, pushed], rest, first_tag=3)
    tb.check_complete([wide, waiting, pushed], first_tag=2)
    assert [record["tag"]["alloc"] for record in tb.res[start:]] == [2] * 144 + [3] * 12 + [4] * 12
    assert len(erased_indices(tb, 2)) == 140 and not erased_indices(tb, 3) and not erased_indices(tb, 4)

    # A close while dropping that matches nothing counts only the dropped beat
    dropping = make_desc(layers=2, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=60)
    again = make_desc(layers=1, qm=4, group=12, num_prb=1, num_sym=1, alloc_num=61)
    cut = alloc_stream(dropping)
    bad = find(cut, KIND_RX, 0, 2)
    cut[bad]["user"] ^= 1
    del cut[bad + 3:]
    before = tb.drops
    rest = await tb.run([dropping], cut + alloc_stream(again) + alloc_stream(again),
                        stop_after=tb.cycle + 300, first_tag=5)
    assert tb.drops - before == len(cut) - bad + 1
    await tb.run([again], rest, first_tag=6)
    tb.check_complete([dropping, again], first_tag=5)
    assert not erased_indices(tb, 6)


# TIME BASE AND STALLS
def rx_in(tb, first, last):
    """Received vectors taken in cycles first to last."""
    return [entry for entry in tb.rx_log if first <= entry[0] <= last]


def check_stamps(tb):
    """No received vector follows a stalled take, and no two share a time stamp."""
    for before, after in zip(tb.rx_log, tb.rx_log[1:]):
        assert not (after[0] == before[0] + 1 and before[1]), f"takes in cycles {before[0]} and {after[0]}"
        assert after[3] != before[3], f"time stamp {after[3]} shared by cycles {before[0]} and {after[0]}"
    received = [record["tag"]["arrival"] for record in tb.res if not record["tag"]["erased"]]
    assert received == [entry[3] for entry in tb.rx_log]


@cocotb.test()
async def stall_spaces_time_stamps(dut):
    tb = await bench(dut, 30)
    desc = make_desc(layers=1, qm=2, group=12, num_prb=6, num_sym=1, alloc_num=30)
    start = tb.cycle
    long_stall = (start + 12, start + 51)
    tb.knobs.update(stall=lambda cycle: long_stall[0] <= cycle <= long_stall[1]
                    or (start + 70 <= cycle < start + 100 and cycle % 2 == 0))
    await tb.run([desc], alloc_stream(desc))
    check_stamps(tb)

    # Inside the long stall a received vector is taken every second cycle, two counts apart
    inside = rx_in(tb, long_stall[0], long_stall[1])
    assert len(inside) >= 16, inside
    for before, after in zip(inside, inside[1:]):
        assert after[0] - before[0] >= 2
        assert after[3] - before[3] == 2, f"stamps {before[3]} and {after[3]} during the stall"
    gaps = [after[0] - before[0] for before, after in zip(inside, inside[1:])]
    assert gaps.count(2) >= len(gaps) - 3, gaps

    # Every received vector is stamped with the cycles counted before it
    counted = 0
    stalled = tb.knobs["stall"]
    taken = {entry[0] for entry in tb.rx_log}
    stamps = {}
    for cycle in range(start + 1, tb.cycle + 1):
        if cycle in taken:
            stamps[cycle] = counted
        if not stalled(cycle) or cycle in taken or cycle - 1 in taken:
            counted += 1
    first_stamp = tb.rx_log[0][3] - stamps[tb.rx_log[0][0]]
    assert [entry[3] - first_stamp for entry in tb.rx_log] == [stamps[entry[0]] for entry in tb.rx_log]


@cocotb.test()
async def stall_alternating(dut):
    tb = await bench(dut, 31)
    # A stall in every second cycle takes at most one received vector in two cycles,
    # and a stall in every third cycle lets an unstalled take be followed at once
    descs = [make_desc(layers=2, qm=2, group=4, num_prb=2, num_sym=1, alloc_num=31),
             make_desc(layers=1, qm=2, group=6, num_prb=2, num_sym=1, alloc_num=32, unlimited=1)]
    tb.knobs.update(stall=lambda cycle: cycle % 2 == 0)
    await tb.run(descs[:1], alloc_stream(descs[0]))
    tb.knobs.update(stall=lambda cycle: cycle % 3 == 0)
    await tb.run(descs[1:], alloc_stream(descs[1]), first_tag=1)
    check_stamps(tb)
    runs = [after[0] - before[0] for before, after in zip(tb.rx_log, tb.rx_log[1:])]
    assert 1 in runs and 2 in runs


@cocotb.test()
async def random_stall_and_hold(dut):
    tb = await bench(dut, 32)
    hold = [False]

    def hold_runs(cycle):
        if random.random() < 0.03:
            hold[0] = not hold[0]
        return hold[0]

    tb.knobs.update(valid=0.8, qr_ready=0.6, rot_ready=0.7, stall=0.4, hold=hold_runs,
                    dispatch_delay=(1, 20))
    descs = []
    for number in range(14):
        layers = random.randint(1, 4)
        avg = random.randint(layers, 64)
        descs.append(make_desc(layers=layers, qm=random.choice([2, 4, 6, 8]),
                               group=random.choice([4, 6, 12]), num_prb=random.randint(1, 2),
                               num_sym=random.randint(1, 2), avg=avg,
                               cap=random.randint(avg, 512), unlimited=random.getrandbits(1),
                               alloc_num=number * 11 + 3))
    beats = [item for desc in descs for item in alloc_stream(desc)]
    await tb.run(descs, beats, max_cycles=80000)
    check_stamps(tb)
    stalled_takes = sum(entry[1] for entry in tb.rx_log)
    assert stalled_takes > 50, stalled_takes


# UNLIMITED ALLOCATIONS
@cocotb.test()
async def budget_hold_admission(dut):
    tb = await bench(dut, 33)
    unlimited = make_desc(layers=1, qm=2, group=12, num_prb=1, num_sym=1, unlimited=1, alloc_num=70)
    budgeted = make_desc(layers=1, qm=2, group=12, num_prb=1, num_sym=1, alloc_num=71)
    release = tb.cycle + 80
    tb.knobs.update(hold=lambda cycle: cycle < release)
    descs = [unlimited, budgeted, dict(unlimited, alloc_num=72), dict(budgeted, alloc_num=73)]
    beats = [item for desc in descs for item in alloc_stream(desc)]

    # The unlimited REs go in under the hold and the budgeted ones wait for the cycle after it drops
    rest = await tb.run(descs, beats, stop_after=release + 12)
    takes = {tag: [entry[0] for entry in tb.rx_log if entry[2] == tag] for tag in range(4)}
    assert len(takes[0]) == 12 and takes[0][-1] < release - 20
    assert takes[1] == list(range(release + 1, release + 13)), takes[1]

    # The next unlimited allocation is not held back by the hold, the budgeted one behind it is
    raised = tb.cycle + 1
    dropped = raised + 60
    tb.knobs.update(hold=lambda cycle: raised <= cycle < dropped)
    await tb.run(descs[2:], rest, first_tag=2)
    takes = {tag: [entry[0] for entry in tb.rx_log if entry[2] == tag] for tag in range(4)}
    assert len(takes[2]) == 12 and takes[2][-1] < dropped - 20
    assert takes[3] == list(range(dropped + 1, dropped + 13)), takes[3]


# SOFT INPUT

def soft(**fields):
    return make_desc(soft_en=1, **fields)


def interleave(first, second, share=0.5):
    """Two beat lists merged at random, each in its own order."""
    first, second, merged = deque(first), deque(second), []
    while first or second:
        pick = first if second and first and random.random() < share else (first or second)
        merged.append(pick.popleft())
    return merged


def soft_records(tb, alloc):
    return [record for record in tb.res if record["tag"]["alloc"] == alloc]


@cocotb.test()
async def soft_basic(dut):
    tb = await bench(dut, 50)
    tb.knobs.update(valid=0.8, apr_valid=0.5, rot_ready=0.7)
    descs = [make_desc(layers=2, qm=4, num_prb=1, num_sym=1, alloc_num=1),
             soft(layers=2, qm=4, group=6, num_prb=2, num_sym=2, alloc_num=2),
             make_desc(layers=4, qm=8, num_prb=1, num_sym=1, alloc_num=3)]
    beats = [item for desc in descs for item in alloc_stream(desc)]
    await tb.run(descs, beats, apr_beats=apr_stream(descs[1]))
    tb.check_complete(descs)
    records = soft_records(tb, 1)
    assert len(records) == 48 and all(record["la"] and not record["tag"]["erased"] for record in records)
    assert not any(record["la"] for record in soft_records(tb, 0) + soft_records(tb, 2))
    assert tb.apr.beats_taken == 48 * 8 // 16


@cocotb.test()
async def soft_every_size(dut):
    """Every RE size from 2 to 32 bytes, so REs split across beats at every offset."""
    tb = await bench(dut, 51)
    tb.knobs.update(valid=0.7, apr_valid=0.6, rot_ready=0.5, stall=0.2)
    sizes = [(1, 2), (1, 4), (1, 6), (2, 4), (3, 4), (2, 8), (3, 6), (4, 6), (4, 8)]
    descs = []
    for number, (layers, qm) in enumerate(sizes):
        descs.append(soft(layers=layers, qm=qm, group=random.choice((4, 6, 12)), num_prb=1,
                          num_sym=random.randint(1, 2), cap=512, alloc_num=10 + number))
        if number % 3 == 1:
            descs.append(make_desc(layers=layers, qm=qm, num_prb=1, num_sym=1, alloc_num=90 + number))
    for start in range(0, len(descs), 8):
        part = descs[start:start + 8]
        beats = [item for desc in part for item in alloc_stream(desc)]
        apr = [item for desc in part if desc["soft_en"] for item in apr_stream(desc)]
        await tb.run(part, beats, max_cycles=60000, apr_beats=apr, first_tag=start)
    assert all(record["la"] for record in tb.res if record["tag"]["cfg"]["soft_en"])
    assert tb.apr.pending() == 0


@cocotb.test()
async def apr_window_ahead(dut):
    """A priori bytes run ahead until the window, 64 REs past the oldest RE not released."""
    tb = await bench(dut, 52)
    desc = soft(layers=1, qm=2, group=4, num_prb=12, num_sym=1, alloc_num=5)  # 144 REs, 2 bytes
    start = tb.cycle
    taken = []

    def input_valid(cycle):
        if cycle == start + 40:
            taken.append(tb.apr.beats_taken)
        return cycle > start + 40

    tb.knobs.update(valid=input_valid, rot_ready=0.3)
    await tb.run([desc], alloc_stream(desc), apr_beats=apr_stream(desc))
    # Eight REs a beat: the beats up to RE 63 are taken, the ninth waits
    assert taken == [8]
    assert tb.apr.waits > 40
    assert all(record["la"] for record in tb.res)


@cocotb.test()
async def apr_window_behind(dut):
    """Received vectors run ahead up to the admission limit of REs between ingest and dispatch while the a
    priori stream lags, and the time base stops while the oldest RE waits for its bytes alone."""
    tb = await bench(dut, 53)
    # At cap 24 the outstanding bytes allow 48 REs of 32 bytes, more than the admission limit
    descs = [soft(layers=4, qm=8, group=4, num_prb=4, num_sym=1, cap=24, alloc_num=6),
             make_desc(layers=2, qm=2, group=4, num_prb=1, num_sym=1, cap=8, alloc_num=7)]
    start = tb.cycle
    tb.knobs.update(apr_valid=lambda cycle: cycle > start + 400 and cycle % 3 == 0,
                    dispatch_delay=(1, 3))
    beats = [item for desc in descs for item in alloc_stream(desc)]
    await tb.run(descs, beats, apr_beats=apr_stream(descs[0]))
    assert tb.max_pending == PENDING_MAX_SOFT
    assert tb.apr_wait_cycles > 300
    # REs received during the wait are stamped at least two counts apart
    stalled = [entry for entry in tb.rx_log if entry[0] < start + 400]
    for before, after in zip(stalled[PENDING_MAX_SOFT - 8:], stalled[PENDING_MAX_SOFT - 7:]):
        assert after[3] - before[3] >= 1
    # The hard REs behind the soft allocation leave after it, in order
    assert [record["tag"]["alloc"] for record in tb.res] == [0] * 48 + [1] * 12


@cocotb.test()
async def apr_time_stop_spacing(dut):
    """While time stops for a priori bytes, one received vector every second cycle."""
    tb = await bench(dut, 54)
    desc = soft(layers=1, qm=2, group=12, num_prb=4, num_sym=1, alloc_num=8)
    start = tb.cycle
    tb.knobs.update(apr_valid=lambda cycle: cycle > start + 120, dispatch_delay=(1, 2))
    await tb.run([desc], alloc_stream(desc), apr_beats=apr_stream(desc))
    waiting = [entry for entry in tb.rx_log if start + 20 < entry[0] < start + 110]
    assert len(waiting) > 5
    assert tb.apr_wait_cycles > 50
    for before, after in zip(waiting, waiting[1:]):
        assert after[0] - before[0] >= 2, f"takes in cycles {before[0]} and {after[0]}"
        assert after[3] - before[3] == 2, f"stamps {before[3]} and {after[3]} while time stops"
    # Every RE is stamped at its received vector, and the wait moves the stamps later on
    # the block's time base, which kept running. A waiting cycle that takes a received
    # vector, or follows one, counts on both bases, and at most the admission limit of
    # REs is taken while nothing leaves.
    assert tb.apr_wait_cycles > 50 and tb.apr_wait_cycles - 2 * PENDING_MAX_SOFT < tb.offset < tb.apr_wait_cycles
    arrivals = [record["tag"]["arrival"] for record in tb.res]
    assert arrivals == sorted(arrivals)
    assert [arrival - tb.offset for arrival in arrivals] == [entry[3] for entry in tb.rx_log]


@cocotb.test()
async def apr_skip(dut):
    tb = await bench(dut, 55)
    tb.knobs.update(apr_valid=0.7, rot_ready=0.8)
    lost = soft(layers=2, qm=2, num_prb=1, num_sym=1, alloc_num=20)
    lost_too = soft(layers=1, qm=4, num_prb=1, num_sym=2, alloc_num=21)
    kept = soft(layers=3, qm=2, group=6, num_prb=1, num_sym=1, alloc_num=22)
    descs = [lost, lost_too, kept]
    beats = [item for desc in descs for item in alloc_stream(desc)]
    await tb.run(descs, beats, apr_beats=apr_stream(kept))
    tb.check_complete(descs)
    assert all(record["tag"]["erased"] for record in soft_records(tb, 0) + soft_records(tb, 1))
    assert not any(record["tag"]["erased"] for record in soft_records(tb, 2))
    assert tb.apr_events["amisorder"] == 2


@cocotb.test()
async def apr_close(dut):
    """A flagged beat inside an a priori allocation closes it, and its REs not in leave erased."""
    tb = await bench(dut, 56)
    tb.knobs.update(valid=0.6, apr_valid=0.7)
    first = soft(layers=2, qm=4, num_prb=1, num_sym=2, alloc_num=30)  # 24 REs of 8 bytes
    second = soft(layers=1, qm=6, num_prb=1, num_sym=1, alloc_num=31)
    descs = [first, second]
    beats = [item for desc in descs for item in alloc_stream(desc)]
    apr = apr_stream(first)[:5] + apr_stream(second)
    await tb.run(descs, beats, apr_beats=apr)
    erased = [record["tag"]["index"] for record in soft_records(tb, 0) if record["tag"]["erased"]]
    assert erased == list(range(10, 24))
    assert tb.apr_events["amisorder"] == 1
    assert all(record["la"] for record in soft_records(tb, 1))


@cocotb.test()
async def apr_no_match(dut):
    """A flagged beat for no pending soft descriptor is dropped with the beats after it, and
    every beat without the flag while no allocation is open is one event."""
    tb = await bench(dut, 57)
    desc = soft(layers=2, qm=2, num_prb=1, num_sym=1, alloc_num=40)
    junk = [apr_beat(), apr_beat(), apr_beat(41), apr_beat(), apr_beat(last=True), apr_beat(99)]
    await tb.run([desc], alloc_stream(desc), apr_beats=junk + apr_stream(desc))
    assert tb.apr_events["amisorder"] == 6 and tb.apr.stray == 4
    assert all(record["la"] for record in tb.res)


@cocotb.test()
async def apr_close_no_match(dut):
    """A close whose beat matches nothing counts twice, and the closed allocation's REs not
    in leave erased."""
    tb = await bench(dut, 58)
    desc = soft(layers=4, qm=4, num_prb=1, num_sym=1, alloc_num=45)  # 12 REs of 16 bytes
    apr = apr_stream(desc)[:4] + [apr_beat(46)]
    await tb.run([desc], alloc_stream(desc), apr_beats=apr)
    assert [record["tag"]["erased"] for record in tb.res] == [0] * 4 + [1] * 8
    assert tb.apr_events["amisorder"] == 2


@cocotb.test()
async def apr_short(dut):
    tb = await bench(dut, 59)
    desc = soft(layers=3, qm=6, num_prb=1, num_sym=1, alloc_num=50)  # 12 REs of 18 bytes
    after = soft(layers=1, qm=2, num_prb=1, num_sym=1, alloc_num=51)
    beats = alloc_stream(desc) + alloc_stream(after)
    apr = apr_stream(desc)[:6]
    apr[-1]["last"] = True
    await tb.run([desc, after], beats, apr_beats=apr + apr_stream(after))
    # Six beats hold 96 bytes: five whole REs, the sixth runs with zero a priori
    zapr = [record["tag"]["zapr"] for record in soft_records(tb, 0)]
    assert zapr == [0] * 5 + [1] * 7
    assert not any(record["la"] for record in soft_records(tb, 0)[5:])
    assert tb.apr_events == dict(amisorder=0, ashort=1, anotlast=0)


@cocotb.test()
async def apr_notlast(dut):
    tb = await bench(dut, 60)
    desc = soft(layers=2, qm=6, num_prb=1, num_sym=1, alloc_num=55)
    after = soft(layers=2, qm=2, num_prb=1, num_sym=1, alloc_num=56)
    beats = alloc_stream(desc) + alloc_stream(after)
    apr = apr_stream(desc, last=False) + apr_stream(after)
    await tb.run([desc, after], beats, apr_beats=apr)
    assert tb.apr_events == dict(amisorder=0, ashort=0, anotlast=1)
    assert all(record["la"] for record in tb.res)


@cocotb.test()
async def apr_input_skip(dut):
    """An allocation skipped on the input stream still takes its a priori bytes, and one
    skipped on the a priori stream still takes its received vectors; both leave erased."""
    tb = await bench(dut, 61)
    tb.knobs.update(valid=0.7, apr_valid=0.6)
    lost_input = soft(layers=2, qm=4, num_prb=1, num_sym=1, alloc_num=60)
    lost_apr = soft(layers=1, qm=4, num_prb=1, num_sym=1, alloc_num=61)
    kept = soft(layers=2, qm=2, num_prb=1, num_sym=1, alloc_num=62)
    descs = [lost_input, lost_apr, kept]
    beats = alloc_stream(lost_apr) + alloc_stream(kept)
    apr = apr_stream(lost_input) + apr_stream(kept)
    await tb.run(descs, beats, apr_beats=apr)
    tb.check_complete(descs)
    assert all(record["tag"]["erased"] for record in soft_records(tb, 0) + soft_records(tb, 1))
    assert not any(record["la"] for record in soft_records(tb, 0) + soft_records(tb, 1))
    assert all(record["la"] for record in soft_records(tb, 2))
    assert tb.drops == 1 and tb.apr_events["amisorder"] == 1


@cocotb.test()
async def apr_enable(dut):
    tb = await bench(dut, 62)
    desc = soft(layers=2, qm=4, num_prb=1, num_sym=1, alloc_num=70)
    start = tb.cycle
    seen = []

    def enable(cycle):
        if cycle == start + 30:
            seen.append((tb.apr.beats_taken, len(tb.res)))
        return cycle > start + 30 and not start + 40 <= cycle < start + 50

    tb.knobs.update(enable=enable, valid=0.5, apr_valid=0.5)
    await tb.run([desc], alloc_stream(desc), apr_beats=apr_stream(desc))
    assert seen == [(0, 0)]
    assert all(record["la"] for record in tb.res)


@cocotb.test()
async def apr_random(dut):
    """Random soft and hard allocations with a priori faults on every rule, and backpressure."""
    tb = await bench(dut, 63)
    tb.knobs.update(valid=0.7, apr_valid=0.6, rot_ready=0.6, stall=0.1, dispatch_delay=(1, 12))
    tag = 0
    for _ in range(14):
        descs = []
        apr = []
        fault = "none"
        for _ in range(random.randint(1, 4)):
            layers, qm = random.randint(1, 4), random.choice((2, 4, 6, 8))
            desc = make_desc(layers=layers, qm=qm, group=random.choice((4, 6, 12)), num_prb=1,
                             num_sym=random.randint(1, 2), cap=512, soft_en=int(random.random() < 0.7),
                             alloc_num=random.getrandbits(8))
            if desc["alloc_num"] in [item["alloc_num"] for item in descs]:
                continue
            descs.append(desc)
            if not desc["soft_en"]:
                continue
            stream = apr_stream(desc)
            fault = random.choice(["none", "none", "short", "notlast", "cut", "lost", "junk",
                                   "gap", "repeat"])
            if fault == "short" and len(stream) > 2:
                stream = stream[:len(stream) // 2]
                stream[-1]["last"] = True
            elif fault == "notlast":
                stream[-1]["last"] = False
            elif fault == "cut":
                stream = stream[:random.randint(1, len(stream))]
            elif fault == "lost":
                stream = []
            elif fault == "junk":
                stream = [apr_beat(), apr_beat(random.getrandbits(8))] + stream
            elif fault == "gap" and len(stream) > 2:
                del stream[random.randint(1, len(stream) - 2)]
            elif fault == "repeat" and len(stream) > 1:
                beat_index = random.randint(1, len(stream) - 1)
                stream.insert(beat_index, dict(stream[beat_index - 1]))
            apr += stream
        # The a priori stream must end on a flagged beat when its last soft allocation was cut,
        # lost or lost step, because the REs behind it wait for a flagged beat and its later
        # beats are taken only while a soft descriptor is pending
        if fault in ("cut", "lost", "gap", "repeat") or apr and not apr[-1]["last"]:
            closer = soft(layers=1, qm=2, num_prb=1, num_sym=1, alloc_num=255)
            if closer["alloc_num"] not in [desc["alloc_num"] for desc in descs]:
                descs.append(closer)
                apr += apr_stream(closer)
        beats = [item for desc in descs for item in alloc_stream(desc)]
        await tb.run(descs, beats, max_cycles=60000, apr_beats=apr, first_tag=tag)
        tag = (tag + len(descs)) % QUEUE_DEPTH
    assert tb.apr_events["ashort"] and tb.apr_events["anotlast"]
    assert tb.apr.misindexed and tb.apr.stray


@cocotb.test()
async def apr_reset_mid_traffic(dut):
    """Reset in the middle of both streams; afterwards a priori beats are dropped until a
    flagged beat matches a new soft descriptor, and a beat in the first cycle is handled."""
    tb = await bench(dut, 64)
    tb.knobs.update(apr_valid=0.8, valid=0.8)
    desc = soft(layers=4, qm=8, num_prb=2, num_sym=1, alloc_num=80)
    apr = apr_stream(desc)
    rest = await tb.run([desc], alloc_stream(desc), apr_beats=apr, stop_after=tb.cycle + 50)
    assert tb.apr.open and tb.apr.beats_taken > 4
    old_apr = list(tb.apr_beats)
    await tb.reset(cycles=2)
    # The rest of the old allocation on both streams, then a new one
    again = soft(layers=2, qm=4, num_prb=1, num_sym=1, alloc_num=80)
    await tb.run([again], list(rest) + alloc_stream(again), apr_beats=old_apr + apr_stream(again))
    assert old_apr and not any(item["user"] >> 8 for item in old_apr)
    assert tb.apr_events["amisorder"] == len(old_apr)
    assert len(tb.res) == 12 and all(record["la"] for record in tb.res)

    # A flagged beat offered from the first cycle after reset, with the descriptor already
    # there, is taken in that cycle
    await tb.reset(cycles=2)
    tb.knobs.update(apr_valid=1.0, valid=1.0)
    third = soft(layers=1, qm=2, num_prb=1, num_sym=1, alloc_num=81)
    first_cycle = tb.cycle + 1
    taken = []

    def watch(cycle):
        if cycle == first_cycle + 1:
            taken.append(tb.apr.beats_taken)
        return True

    tb.knobs.update(enable=watch)
    await tb.run([third], alloc_stream(third), apr_beats=apr_stream(third))
    assert taken == [1]
    assert len(tb.res) == 12 and all(record["la"] for record in tb.res)


@cocotb.test()
async def apr_short_with_erasure(dut):
    """An RE erased on the input stream leaves erased without ZAPR, even in the part of an
    allocation that an early a priori tlast runs with zero a priori."""
    tb = await bench(dut, 65)
    desc = soft(layers=3, qm=6, group=6, num_prb=1, num_sym=2, alloc_num=66)  # 24 REs, 18 bytes
    beats = alloc_stream(desc)
    del beats[find(beats, 1, 0, 1)]
    apr = apr_stream(desc)[:6]
    apr[-1]["last"] = True
    await tb.run([desc], beats, apr_beats=apr)
    tb.check_complete([desc])
    assert erased_indices(tb) == list(range(6, 12))
    zapr = [record["tag"]["index"] for record in tb.res if record["tag"]["zapr"]]
    assert zapr == list(range(5, 6)) + list(range(12, 24))
    assert tb.apr_events["ashort"] == 1


@cocotb.test()
async def apr_staging_full(dut):
    """The a priori stream fills the whole window ahead of the received vectors at the largest
    RE sizes, so the staging holds 64 REs of bytes before any RE is released."""
    tb = await bench(dut, 66)
    tag = 0
    for layers, qm in ((4, 8), (4, 6), (3, 6), (2, 6), (3, 2)):
        desc = soft(layers=layers, qm=qm, group=4, num_prb=8, num_sym=1, cap=512,
                    alloc_num=100 + tag)  # 96 REs
        start = tb.cycle
        before = tb.apr.beats_taken
        counts = []

        def input_valid(cycle, start=start, before=before, counts=counts):
            if cycle == start + 300:
                counts.append(tb.apr.beats_taken - before)
            return cycle > start + 300

        tb.knobs.update(valid=input_valid, rot_ready=0.5)
        await tb.run([desc], alloc_stream(desc), apr_beats=apr_stream(desc), first_tag=tag)
        # Every beat whose REs all lie below RE 64 is in, that is 64 REs of bytes
        assert counts == [4 * layers * qm], counts
        assert all(record["la"] for record in tb.res if record["tag"]["alloc"] == tag)
        tag += 1


def apr_pulses(tb):
    return [cycle for cycle, pulse in tb.amisorder_log if pulse]


@cocotb.test()
async def apr_index_lost_beat(dut):
    """A lost beat inside an allocation shows as a wrong index: one event, the allocation ends
    with its REs not in running with zero a priori, and the beats after it are dropped one
    event each up to the next flagged beat."""
    tb = await bench(dut, 67)
    tb.knobs.update(valid=0.7, apr_valid=0.8)
    desc = soft(layers=2, qm=4, num_prb=1, num_sym=2, alloc_num=90)  # 24 REs of 8 bytes, 12 beats
    after = soft(layers=1, qm=6, num_prb=1, num_sym=1, alloc_num=91)
    beats = alloc_stream(desc) + alloc_stream(after)
    apr = apr_stream(desc)
    del apr[4]
    await tb.run([desc, after], beats, apr_beats=apr + apr_stream(after))
    tb.check_complete([desc, after])
    # Four beats in order hold REs 0 to 7, the rest run with zero a priori
    zapr = [record["tag"]["zapr"] for record in soft_records(tb, 0)]
    assert zapr == [0] * 8 + [1] * 16
    assert all(record["la"] for record in soft_records(tb, 0)[:8])
    assert not any(record["la"] or record["tag"]["erased"] for record in soft_records(tb, 0)[8:])
    assert all(record["la"] for record in soft_records(tb, 1))
    assert tb.apr.misindexed == 1 and tb.apr.stray == 6
    assert tb.apr_events == dict(amisorder=7, ashort=0, anotlast=0)


@cocotb.test()
async def apr_index_repeated_beat(dut):
    """A repeated beat ends the allocation too, so no byte lands on the wrong bits."""
    tb = await bench(dut, 68)
    desc = soft(layers=4, qm=4, num_prb=1, num_sym=1, alloc_num=92)  # 12 REs of 16 bytes
    closer = soft(layers=1, qm=2, num_prb=1, num_sym=1, alloc_num=97)
    apr = apr_stream(desc)
    apr.insert(3, dict(apr[2]))
    beats = alloc_stream(desc) + alloc_stream(closer)
    await tb.run([desc, closer], beats, apr_beats=apr + apr_stream(closer))
    zapr = [record["tag"]["zapr"] for record in soft_records(tb, 0)]
    assert zapr == [0] * 3 + [1] * 9
    assert all(record["la"] for record in soft_records(tb, 1))
    assert tb.apr.misindexed == 1 and tb.apr_events["amisorder"] == 1 + 9


@cocotb.test()
async def apr_index_wraps(dut):
    """The index counts modulo 256, so an allocation of 288 beats runs in order through the
    wrap, while a beat that carries 256 in place of 0 after the wrap would not."""
    tb = await bench(dut, 69)
    tb.knobs.update(apr_valid=0.9, rot_ready=0.8)
    desc = soft(layers=4, qm=8, group=12, num_prb=12, num_sym=1, cap=512, alloc_num=93)  # 144 REs
    apr = apr_stream(desc)
    assert len(apr) == 288 and apr[256]["user"] == 0 and apr[255]["user"] == 255
    await tb.run([desc], alloc_stream(desc), max_cycles=60000, apr_beats=apr)
    assert all(record["la"] and not record["tag"]["zapr"] for record in tb.res)
    assert tb.apr_events == dict(amisorder=0, ashort=0, anotlast=0)
    # The same allocation with beat 260 out of place ends at it
    again = dict(desc, alloc_num=94)
    closer = soft(layers=1, qm=2, num_prb=1, num_sym=1, alloc_num=98)
    apr = apr_stream(again)
    apr[260]["user"] = 5
    await tb.run([again, closer], alloc_stream(again) + alloc_stream(closer), max_cycles=60000,
                 apr_beats=apr + apr_stream(closer), first_tag=1)
    records = soft_records(tb, 1)
    assert [record["tag"]["zapr"] for record in records] == [0] * 130 + [1] * 14
    assert tb.apr.misindexed == 1 and tb.apr_events["amisorder"] == 1 + 27


@cocotb.test()
async def apr_skip_while_waiting(dut):
    """The flagged beat of a later allocation skips an allocation whose a priori bytes were
    lost while the beat itself lies outside the window. The skip erases the lost REs, which
    opens the window, so neither stream hangs."""
    tb = await bench(dut, 70)
    tb.knobs.update(valid=0.9, apr_valid=1.0)
    lost = soft(layers=1, qm=2, group=12, num_prb=12, num_sym=1, alloc_num=95)  # 144 REs
    kept = soft(layers=2, qm=4, num_prb=1, num_sym=1, alloc_num=96)
    descs = [lost, kept]
    beats = [item for desc in descs for item in alloc_stream(desc)]
    await tb.run(descs, beats, apr_beats=apr_stream(kept))
    tb.check_complete(descs)
    assert all(record["tag"]["erased"] for record in soft_records(tb, 0))
    assert all(record["la"] for record in soft_records(tb, 1))
    assert tb.apr.waits > 0
    assert tb.apr_events["amisorder"] == 1


@cocotb.test()
async def apr_close_and_skips_one_a_cycle(dut):
    """A flagged beat that closes one allocation and skips two is three events on three
    successive edges, and the stream takes nothing until the last has left."""
    tb = await bench(dut, 71)
    tb.knobs.update(valid=0.8)
    descs = [soft(layers=2, qm=2, num_prb=1, num_sym=2, alloc_num=100 + number) for number in range(4)]
    beats = [item for desc in descs for item in alloc_stream(desc)]
    apr = apr_stream(descs[0])[:2] + apr_stream(descs[3])
    await tb.run(descs, beats, apr_beats=apr)
    tb.check_complete(descs)
    pulses = apr_pulses(tb)
    assert len(pulses) == 3 and pulses == list(range(pulses[0], pulses[0] + 3))
    assert tb.apr_events["amisorder"] == 3
    erased = [record["tag"]["erased"] for record in tb.res]
    assert erased == [0] * 8 + [1] * 16 + [1] * 48 + [0] * 24


@cocotb.test()
async def apr_pending_until_last_beat(dut):
    """A soft descriptor is pending from its push until its last beat is taken. A surplus beat
    after it finds no open allocation and is one event, and with no soft descriptor left the
    stream holds tready low."""
    tb = await bench(dut, 72)
    first = soft(layers=2, qm=6, num_prb=1, num_sym=1, alloc_num=110)
    second = soft(layers=1, qm=4, num_prb=1, num_sym=1, alloc_num=111)
    descs = [first, second]
    beats = [item for desc in descs for item in alloc_stream(desc)]
    surplus = apr_beat()
    await tb.run(descs, beats, apr_beats=apr_stream(first) + [surplus] + apr_stream(second))
    assert tb.apr.stray == 1 and tb.apr_events["amisorder"] == 1
    assert all(record["la"] for record in tb.res)
    # Nothing pending: the next beat waits
    start = tb.cycle
    await tb.run([], [], apr_beats=[apr_beat()], stop_after=start + 40)
    assert tb.apr_beats and tb.apr_events["amisorder"] == 1


@cocotb.test()
async def apr_enable_holds_flagged_beat(dut):
    """A flagged beat offered while ENABLE is 0 neither skips nor counts, and from the cycle
    ENABLE is 1 it skips the lost allocation and starts its own."""
    tb = await bench(dut, 73)
    lost = soft(layers=2, qm=2, num_prb=1, num_sym=1, alloc_num=120)
    kept = soft(layers=1, qm=4, num_prb=1, num_sym=1, alloc_num=121)
    descs = [lost, kept]
    start = tb.cycle
    seen = []

    def enable(cycle):
        if cycle == start + 40:
            seen.append((tb.apr.pending(), tb.apr.beats_taken, list(apr_pulses(tb))))
        return cycle > start + 40

    tb.knobs.update(enable=enable)
    await tb.run(descs, [item for desc in descs for item in alloc_stream(desc)],
                 apr_beats=apr_stream(kept))
    assert seen == [(2, 0, [])]
    assert apr_pulses(tb) == [start + 42]
    assert all(record["tag"]["erased"] for record in soft_records(tb, 0))
    assert all(record["la"] for record in soft_records(tb, 1))
    assert tb.apr_events["amisorder"] == 1


@cocotb.test()
async def apr_window_wraps(dut):
    """The window compares sequence numbers modulo 2^20. The sequence counters are set just
    below the wrap after reset, as after about a million REs, and an allocation of 144 REs
    runs across it with the a priori bytes ahead."""
    tb = await bench(dut, 74)
    start_seq = (1 << 20) - 40
    await FallingEdge(dut.clk)
    for counter in (dut.rel_seq_q, dut.read_seq_q, dut.la_seq_q, dut.run_seq_q):
        counter.value = start_seq
    tb.now = (tb.now + 1) & TIME_MASK
    tb.announced = tb.seq_base = start_seq
    desc = soft(layers=1, qm=2, group=4, num_prb=12, num_sym=1, alloc_num=5)  # 144 REs, 2 bytes
    start = tb.cycle
    taken = []

    def input_valid(cycle):
        if cycle == start + 40:
            taken.append(tb.apr.beats_taken)
        return cycle > start + 40

    tb.knobs.update(valid=input_valid, rot_ready=0.3)
    await tb.run([desc], alloc_stream(desc), apr_beats=apr_stream(desc))
    assert taken == [8]
    assert tb.apr.waits > 40
    assert all(record["la"] for record in tb.res)


# LOOK-AHEAD RELEASE

def la_records(tb, alloc):
    return [record for record in tb.la_res if record["tag"]["alloc"] == alloc]


@cocotb.test()
async def la_release_before_rotation(dut):
    """Soft REs of two or more layers reach the look-ahead unit while rotation takes nothing."""
    tb = await bench(dut, 80)
    start = tb.cycle
    opened = start + 300
    tb.knobs.update(rot_ready=lambda cycle: cycle > opened)
    descs = [soft(layers=2, qm=4, group=6, num_prb=1, num_sym=2, alloc_num=60),
             make_desc(layers=4, qm=8, group=4, num_prb=1, num_sym=1, alloc_num=61),
             soft(layers=1, qm=6, group=4, num_prb=1, num_sym=1, alloc_num=62),
             soft(layers=4, qm=2, group=12, num_prb=1, num_sym=1, alloc_num=63)]
    beats = [item for desc in descs for item in alloc_stream(desc)]
    apr = [item for desc in descs if desc["soft_en"] for item in apr_stream(desc)]
    await tb.run(descs, beats, apr_beats=apr)
    tb.check_complete(descs)
    first = la_records(tb, 0)
    assert len(first) == 24 and all(record["la"] for record in first)
    early = [cycle for cycle, record in zip(tb.la_cycles, tb.la_res) if record["tag"]["alloc"] == 0]
    assert max(early) < min(tb.res_cycles), f"look-ahead REs up to cycle {max(early)}, rotation from {min(tb.res_cycles)}"
    # The a priori beats run ahead of the vectors, so each RE is written to staging, read and offered in turn
    taken = [entry[0] for entry in tb.rx_log if entry[2] == 0]
    delays = {offered - received for received, offered in zip(taken, early)}
    assert delays == {LA_DELAY}, f"look-ahead offers {sorted(delays)} cycles after the received vector"
    assert not la_records(tb, 1) and not la_records(tb, 2) and len(la_records(tb, 3)) == 12


@cocotb.test()
async def la_random_ready(dut):
    """Soft, hard, short and erased REs with the look-ahead unit, rotation and QR all stalling."""
    tb = await bench(dut, 81)
    tb.knobs.update(valid=0.8, apr_valid=0.5, rot_ready=0.6, la_ready=0.4, qr_ready=0.7, stall=0.1)
    descs = [soft(layers=3, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=70),
             make_desc(layers=2, qm=6, group=6, num_prb=1, num_sym=1, alloc_num=71),
             soft(layers=2, qm=8, group=12, num_prb=1, num_sym=2, alloc_num=72),
             soft(layers=4, qm=4, group=6, num_prb=1, num_sym=1, alloc_num=73),
             soft(layers=1, qm=2, group=4, num_prb=1, num_sym=1, alloc_num=74)]
    streams = [alloc_stream(desc) for desc in descs]
    # A lost received vector erases the rest of its symbol in the third allocation
    del streams[2][find(streams[2], KIND_RX, 1, 3)]
    beats = [item for stream in streams for item in stream]
    short = apr_stream(descs[3])[:3]
    short[-1]["last"] = True
    apr = apr_stream(descs[0]) + apr_stream(descs[2]) + short + apr_stream(descs[4])
    await tb.run(descs, beats, max_cycles=40000, apr_beats=apr)
    tb.check_complete(descs)
    kinds = {(record["tag"]["erased"], record["tag"]["zapr"]) for record in tb.la_res}
    assert {(0, 0), (1, 0), (0, 1)} <= kinds, f"look-ahead REs seen: {sorted(kinds)}"


@cocotb.test()
async def la_hard_release_unchanged(dut):
    """The hard REs ahead of a soft allocation leave for rotation in the same cycles however slowly
    the look-ahead unit takes the soft ones."""
    releases = []
    tb = await bench(dut, 82)
    for la_ready in (lambda cycle: True, lambda cycle: cycle % 7 == 0):
        random.seed(82)
        await tb.reset()
        await tb.idle(20)
        start = tb.cycle
        tb.knobs.update(valid=lambda cycle: cycle % 3 != 0, qr_ready=lambda cycle: True,
                        rot_ready=lambda cycle: cycle % 2 == 0, apr_valid=lambda cycle: True,
                        dispatch_delay=(4, 4), la_ready=la_ready)
        descs = [make_desc(layers=4, qm=8, group=4, num_prb=2, num_sym=1, alloc_num=80),
                 soft(layers=2, qm=4, group=4, num_prb=1, num_sym=2, alloc_num=81),
                 make_desc(layers=2, qm=2, group=6, num_prb=1, num_sym=1, alloc_num=82)]
        beats = [item for desc in descs for item in alloc_stream(desc)]
        await tb.run(descs, beats, apr_beats=apr_stream(descs[1]))
        tb.check_complete(descs)
        releases.append([cycle - start for cycle, record in zip(tb.res_cycles, tb.res)
                         if record["tag"]["alloc"] == 0])
    assert len(releases[0]) == 24 and releases[0] == releases[1], releases


@cocotb.test()
async def la_release_after_apr(dut):
    """A soft RE whose a priori bytes come last is offered to the look-ahead unit as soon as its beat is taken."""
    tb = await bench(dut, 83)
    start = tb.cycle
    tb.knobs.update(apr_valid=lambda cycle: cycle > start + 120, rot_ready=0.0)
    desc = soft(layers=2, qm=4, group=6, num_prb=1, num_sym=2, alloc_num=64)  # 24 REs, two a priori beats a RE pair
    await tb.run([desc], alloc_stream(desc), stop_after=start + 300, apr_beats=apr_stream(desc))
    assert len(tb.rx_log) == 24 and max(entry[0] for entry in tb.rx_log) < start + 120
    # Each beat of 16 bytes completes two REs of 8 bytes
    expected = [cycle + LA_APR_DELAY for cycle in tb.apr_cycles for _ in range(2)]
    assert len(tb.la_cycles) == 24 and not tb.res
    assert tb.la_cycles[0] == expected[0], f"first offer in cycle {tb.la_cycles[0]}, beat in {tb.apr_cycles[0]}"
    assert all(offer >= want for offer, want in zip(tb.la_cycles, expected))
