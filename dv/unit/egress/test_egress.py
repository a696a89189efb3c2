import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import hsd_pack as hp

FLUSH_WAIT = 16
QMS = (2, 4, 6, 8)


def make_re(rng, seq, alloc, index, last, layers, qm, stat_en):
    count = layers * qm
    llr = [rng.randint(-127, 127) for _ in range(count)]
    stat = hp.zero("stat_beat_t")
    stat.update(
        index=index,
        alloc=alloc,
        nodes=rng.randint(0, 512),
        grant=rng.randint(0, 512),
        exh=rng.randint(0, 1),
        done=rng.randint(0, 1),
        hard=rng.getrandbits(count),
        zapr=rng.randint(0, 1),
    )
    # Bytes past nbytes are filled with noise that egress must drop
    padded = [v & 0xFF for v in llr] + [rng.randint(0, 255) for _ in range(32 - count)]
    rec = dict(
        slot=seq % 512,
        llr=sum(b << (8 * i) for i, b in enumerate(padded)),
        nbytes=count,
        last_in_alloc=int(last),
        stat_en=int(stat_en),
        stat=stat,
    )
    return dict(seq=seq, alloc=alloc, llr=llr, rec=rec, stat_en=stat_en, last=last)


def make_allocs(rng, count, seq=0, alloc=0, sizes=None):
    res = []
    for _ in range(count):
        layers = rng.randint(1, 4)
        qm = rng.choice(QMS)
        stat_en = rng.random() < 0.6
        num = sizes if sizes is not None else rng.randint(1, 30)
        for index in range(num):
            res.append(make_re(rng, seq, alloc, index, index == num - 1, layers, qm, stat_en))
            seq += 1
        alloc = (alloc + 1) % 16
    return res


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.slots = {}  # slot -> (re, cycle written)
        self.cycle = 0
        self.retry_prob = 0.0
        self.llr_ready_prob = 1.0
        self.stat_ready_prob = 1.0
        self.errors = []
        self.beats = []  # (cycle, data bytes, keep, last, user)
        self.stats = []
        self.freed = []
        self.alloc_done = []
        self.re_reports = 0
        self.bytes_counted = 0
        self.bytes_seen = 0
        self.received_bytes = 0
        self.received_stats = 0
        self.expected_stream = []

    async def reset(self):
        dut = self.dut
        dut.rob_egress_rd_valid.value = 0
        dut.rob_egress_rd_retry.value = 0
        dut.rob_egress_rd_data.value = 0
        dut.m_axis_llr_tready.value = 0
        dut.m_axis_stat_tready.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1

    def write(self, re):
        slot = re["seq"] % 512
        if slot in self.slots:
            self.errors.append(f"slot {slot} written twice")
        self.slots[slot] = (re, self.cycle)

    async def rob(self):
        dut = self.dut
        while True:
            await ReadOnly()
            rd_en = int(dut.egress_rob_rd_en.value)
            rd_slot = int(dut.egress_rob_rd_slot.value) if rd_en else None
            free = int(dut.egress_rob_free.value)
            free_slot = int(dut.egress_rob_free_slot.value) if free else None
            await RisingEdge(dut.clk)
            self.cycle += 1
            if free:
                if free_slot not in self.slots:
                    self.errors.append(f"free of empty slot {free_slot}")
                else:
                    re, _ = self.slots.pop(free_slot)
                    self.check_left(re)
                    self.freed.append(free_slot)
            if rd_en and rd_slot in self.slots and self.rng.random() >= self.retry_prob:
                dut.rob_egress_rd_valid.value = 1
                dut.rob_egress_rd_retry.value = 0
                dut.rob_egress_rd_data.value = hp.pack("rob_rec_t", self.slots[rd_slot][0]["rec"])
            else:
                dut.rob_egress_rd_valid.value = 0
                dut.rob_egress_rd_retry.value = rd_en
            dut.m_axis_llr_tready.value = int(self.rng.random() < self.llr_ready_prob)
            dut.m_axis_stat_tready.value = int(self.rng.random() < self.stat_ready_prob)

    def check_left(self, re):
        end = re["end_byte"]
        if self.received_bytes < end:
            self.errors.append(f"RE {re['seq']} freed with {self.received_bytes} of {end} bytes sent")
        if re["stat_en"] and self.received_stats < re["stat_number"] + 1:
            self.errors.append(f"RE {re['seq']} freed before its status beat")

    async def sink(self):
        dut = self.dut
        prev = None
        prev_stat = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid = int(dut.m_axis_llr_tvalid.value)
            ready = int(dut.m_axis_llr_tready.value)
            beat = None
            if valid:
                beat = (
                    int(dut.m_axis_llr_tdata.value),
                    int(dut.m_axis_llr_tkeep.value),
                    int(dut.m_axis_llr_tlast.value),
                    int(dut.m_axis_llr_tuser.value),
                )
            if prev is not None and beat != prev:
                self.errors.append(f"LLR beat changed or dropped before its transfer at cycle {self.cycle}")
            prev = beat if (valid and not ready) else None
            counted = int(dut.egress_ingest_bytes.value)
            stat_valid = int(dut.m_axis_stat_tvalid.value)
            stat_ready = int(dut.m_axis_stat_tready.value)
            stall = int(dut.egress_ingest_stall.value)
            if stall != int((valid and not ready) or (stat_valid and not stat_ready)):
                self.errors.append("egress_ingest_stall wrong")
            if valid and ready:
                data, keep, last, user = beat
                width = bin(keep).count("1")
                if keep != (1 << width) - 1:
                    self.errors.append(f"tkeep {keep:04x} not contiguous")
                if counted != width:
                    self.errors.append(f"egress_ingest_bytes {counted} for {width} bytes")
                self.beats.append((self.cycle, [(data >> (8 * i)) & 0xFF for i in range(width)], last, user))
                self.received_bytes += width
            elif counted:
                self.errors.append("egress_ingest_bytes without a transfer")
            stat = None
            if stat_valid:
                stat = (int(dut.m_axis_stat_tdata.value), int(dut.m_axis_stat_tlast.value))
            if prev_stat is not None and stat != prev_stat:
                self.errors.append("status beat changed or dropped before its transfer")
            prev_stat = stat if (stat_valid and not stat_ready) else None
            if stat_valid and stat_ready:
                self.stats.append(stat)
                self.received_stats += 1
            if int(dut.egress_ctrl_re_valid.value):
                self.re_reports += 1
                report = hp.unpack("stat_beat_t", dut.egress_ctrl_re_stat.value)
                # Allocation control counts from the report, which leaves out the hard bits
                counted = dict(self.expected_stream[self.re_reports - 1]["rec"]["stat"], hard=0)
                if report != counted:
                    self.errors.append(f"RE report {self.re_reports - 1} carries the wrong status")
            if int(dut.egress_ctrl_alloc_done.value):
                self.alloc_done.append(int(dut.egress_ctrl_alloc_tag.value))

    def prepare(self, res):
        end = sum(len(r["llr"]) for r in self.expected_stream)
        stat_number = sum(1 for r in self.expected_stream if r["stat_en"])
        for re in res:
            end += len(re["llr"])
            re["end_byte"] = end
            if re["stat_en"]:
                re["stat_number"] = stat_number
                stat_number += 1
        self.expected_stream.extend(res)

    async def finish(self, limit=30000):
        for _ in range(limit):
            if not self.slots and len(self.freed) >= len(self.expected_stream):
                break
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 5)
        assert not self.errors, "\n".join(self.errors[:20])
        failures = int(self.dut.u_hsd_egress_chk.failures.value) - self.failures_before
        assert failures == 0, f"{failures} assertion failures"
        self.check_stream()

    def check_stream(self):
        res = self.expected_stream
        # Split the received beats into allocations at tlast
        allocs = []
        current = []
        for beat in self.beats:
            current.append(beat)
            if beat[2]:
                allocs.append(current)
                current = []
        assert not current, "beats after the last tlast"
        groups = []
        for re in res:
            if not groups or groups[-1][-1]["last"]:
                groups.append([])
            groups[-1].append(re)
        assert len(allocs) == len(groups), f"{len(allocs)} allocations sent, {len(groups)} expected"
        for beats, group in zip(allocs, groups):
            got = [b for beat in beats for b in beat[1]]
            exp = [v & 0xFF for re in group for v in re["llr"]]
            assert got == exp, f"allocation {group[0]['alloc']}: bytes differ"
            for beat in beats:
                assert beat[3] == group[0]["alloc"], "tuser is not the allocation tag"
        exp_stats = [(hp.pack("stat_beat_t", re["rec"]["stat"]), int(re["last"])) for re in res if re["stat_en"]]
        assert self.stats == exp_stats, "status beats differ"
        assert self.freed == [re["seq"] % 512 for re in res], "slots not freed in order"
        assert self.re_reports == len(res)
        assert self.alloc_done == [g[0]["alloc"] for g in groups]


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    bench = Bench(dut, seed)
    cocotb.start_soon(bench.rob())
    cocotb.start_soon(bench.sink())
    await bench.reset()
    await RisingEdge(dut.clk)
    bench.failures_before = int(dut.u_hsd_egress_chk.failures.value)
    return bench


@cocotb.test()
async def random_stream(dut):
    """Random allocations, late writes, retries and sink stalls on both ports."""
    bench = await start(dut, 5)
    bench.retry_prob = 0.15
    bench.llr_ready_prob = 0.7
    bench.stat_ready_prob = 0.6
    res = make_allocs(bench.rng, 30)
    bench.prepare(res)
    order = list(res)
    # Records arrive out of order within a window, as engines finish
    window = []
    while order or window:
        while order and len(window) < 24:
            window.append(order.pop(0))
        pick = window.pop(bench.rng.randrange(len(window)))
        # Keep the model within the 512 slots
        while len(bench.slots) >= 500:
            await RisingEdge(dut.clk)
        bench.write(pick)
        await ClockCycles(dut.clk, bench.rng.choice([1, 1, 2, 3, 8, 25]))
    await bench.finish()


@cocotb.test()
async def full_beats_and_rate(dut):
    """REs ready ahead: every beat full but the last, one beat per cycle."""
    bench = await start(dut, 9)
    res = []
    seq = 0
    for alloc, (layers, qm, num) in enumerate(((2, 8, 64), (3, 6, 40), (1, 2, 50), (4, 8, 64))):
        for index in range(num):
            res.append(make_re(bench.rng, seq, alloc, index, index == num - 1, layers, qm, alloc % 2 == 0))
            seq += 1
    bench.prepare(res)
    for re in res:
        bench.write(re)
    await bench.finish()
    for beat in bench.beats:
        assert beat[2] or len(beat[1]) == 16, "partial beat inside an allocation"
    # 64 REs of 16 bytes leave in 64 consecutive beats
    cycles = [beat[0] for beat in bench.beats[:64]]
    assert cycles[-1] - cycles[0] == 63, f"first 64 beats took {cycles[-1] - cycles[0] + 1} cycles"


@cocotb.test()
async def flush_after_wait(dut):
    """A partial beat leaves after the flush wait when the next RE is late."""
    bench = await start(dut, 13)
    res = [make_re(bench.rng, seq, 3, seq, seq == 5, 1, 6, True) for seq in range(6)]
    bench.prepare(res)
    bench.write(res[0])
    bench.write(res[1])
    written = bench.cycle
    await ClockCycles(dut.clk, 60)
    # 12 bytes waited: one partial beat, sent within the flush wait plus the pipeline
    assert len(bench.beats) == 1, f"{len(bench.beats)} beats before the next RE"
    cycle, data, last, _ = bench.beats[0]
    assert len(data) == 12 and not last
    delay = cycle - written
    assert FLUSH_WAIT <= delay <= FLUSH_WAIT + 8, f"partial beat after {delay} cycles"
    # Next REs arrive close together and share a new beat
    for re in res[2:]:
        bench.write(re)
        await ClockCycles(dut.clk, 3)
    await bench.finish()
    assert [len(b[1]) for b in bench.beats] == [12, 16, 8]


@cocotb.test()
async def held_beat_without_flush(dut):
    """A next RE within the flush wait joins the same beat."""
    bench = await start(dut, 17)
    res = [make_re(bench.rng, seq, 7, seq, seq == 3, 2, 4, False) for seq in range(4)]
    bench.prepare(res)
    for re in res:
        bench.write(re)
        await ClockCycles(dut.clk, FLUSH_WAIT - 6)
    await bench.finish()
    assert [len(b[1]) for b in bench.beats] == [16, 16]


@cocotb.test()
async def small_re_one_sided_stall(dut):
    """Small REs with status against long stalls on one output at a time, then on the other."""
    bench = await start(dut, 21)
    res = []
    seq = 0
    for alloc in range(20):
        num = bench.rng.randint(8, 40)
        for index in range(num):
            res.append(make_re(bench.rng, seq, alloc % 16, index, index == num - 1, 1, 2, True))
            seq += 1
    bench.prepare(res)

    async def stalls():
        while True:
            bench.llr_ready_prob, bench.stat_ready_prob = 0.0, 1.0
            await ClockCycles(dut.clk, bench.rng.randint(150, 450))
            bench.llr_ready_prob, bench.stat_ready_prob = 1.0, 0.0
            await ClockCycles(dut.clk, bench.rng.randint(150, 450))

    cocotb.start_soon(stalls())
    for re in res:
        while len(bench.slots) >= 500:
            await RisingEdge(dut.clk)
        bench.write(re)
        await ClockCycles(dut.clk, bench.rng.choice([1, 1, 2, 5]))
    await bench.finish(limit=60000)



def held_beats(res, ready):
    """Beat sizes of dense packing under the partial-beat hold of the interface specification (LLR stream). A
    beat leaves when full, at the end of its allocation, or FLUSH_WAIT cycles after its first byte was staged,
    and an RE joins a beat only before then. ready gives the cycle at which each RE can be staged."""
    beats = []
    fill = 0
    start = 0
    for re, cycle in zip(res, ready):
        if fill and cycle - start >= FLUSH_WAIT:
            beats.append(fill)
            fill = 0
        if not fill:
            start = cycle
        fill += len(re["llr"])
        while fill >= 16:
            beats.append(16)
            fill -= 16
            start = cycle
        if re["last"] and fill:
            beats.append(fill)
            fill = 0
    if fill:
        beats.append(fill)
    return beats


@cocotb.test()
async def hold_counts_from_first_byte(dut):
    """QPSK REs 15 cycles apart: each RE joins the beat of the one before it, and every partial beat leaves
    within the hold of its first byte. Then a sink stall outlasts the hold of a staged beat, which must take
    no further RE and leave right behind the beat at the port."""
    bench = await start(dut, 25)
    gap = FLUSH_WAIT - 1
    res = [make_re(bench.rng, seq, 4, seq, seq == 19, 1, 2, False) for seq in range(20)]
    bench.prepare(res)
    writes = []
    stall_end = None
    for number, re in enumerate(res):
        if number == 8:
            bench.llr_ready_prob = 0.0
        if number == 14:
            bench.llr_ready_prob = 1.0
            stall_end = bench.cycle
        bench.write(re)
        writes.append(bench.cycle)
        await ClockCycles(dut.clk, gap)
    await bench.finish()
    sizes = [len(beat[1]) for beat in bench.beats]

    # Sink ready: the model on the write cycles, as every RE is staged a fixed delay after its write
    expected = held_beats(res[:8], writes[:8])
    assert sizes[:len(expected)] == expected, f"beats of {sizes} bytes, {expected} first expected"
    first = 0
    for cycle, data, _, _ in bench.beats[:len(expected)]:
        delay = cycle - writes[first]
        assert FLUSH_WAIT <= delay <= FLUSH_WAIT + 8, f"beat of RE {first} left {delay} cycles after its write"
        first += len(data) // 2

    # Sink stalled: REs 8 and 9 wait at the port, REs 10 and 11 in the stage past their hold
    assert sizes[4:6] == [4, 4], f"beats of {sizes} bytes, REs 8 to 11 in two beats of 4 expected"
    assert bench.beats[4][0] > stall_end, "a beat was taken during the stall"
    assert bench.beats[5][0] == bench.beats[4][0] + 1, "held beat did not follow the beat at the port"
