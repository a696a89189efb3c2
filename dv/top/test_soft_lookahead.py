import os

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

import hsd_pack
from hsd_env import ERR_SHORT, RECOMMENDED, Desc, Env, apply_view, apr_stream_beats, bounded, has_port, now
from hsd_measure import CYCLES_PER_RE_TARGET
from test_latency import bound, check_timed, searched, watch_ports

# Soft REs take the look-ahead path in the model. HSD_DESCENT=slice checks a block without the look-ahead unit.
DESCENT = os.environ.get("HSD_DESCENT", "lookahead")

ORDERS = {0: "natural", 1: "sorted", 2: "residual"}
LA_RECORDS = hsd_pack.param("LA_RECORDS")
QR_LEAVE_MAX = 111  # cycles from a group's pilot beat until it has left QR, while QR's outputs are ready
LATE_APR = 300  # cycles from the pilot beat to the late a priori beat
QUIET = 200  # cycles without an input beat that show the input held


# STIMULUS
def soft(env, number, layers, qm, group, order, nprb=1, nsym=1, avg=None, cap=None, snr_db=20, post=False, frac=3):
    """Soft allocation with FA = 3, radius 4 and AVG = CAP = L unless given."""
    desc = Desc(nprb=nprb, nsym=nsym, layers=layers, qm=qm, group=group, order=order, radius=4, frac=frac, clip=127,
                avg=avg or layers, cap=cap or layers, alloc_num=number, soft=True, post=post, apr_frac=3)
    return env.make(desc, snr_db=snr_db)


def hard(env, number, layers, qm, group, order, avg, cap, nprb=1):
    desc = Desc(nprb=nprb, nsym=1, layers=layers, qm=qm, group=group, order=order, radius=4, frac=3, clip=127,
                avg=avg, cap=cap, alloc_num=number)
    return env.make(desc, snr_db=20)


def cut_symbols(alloc, received):
    """Sets tlast on the given received vector of the first group of every symbol and drops the rest of the
    symbol, so the group's later REs and every later group of the symbol are erased (SHORT)."""
    desc = alloc.desc
    per_symbol = (desc.layers + desc.group) * desc.re_per_sym // desc.group
    beats = []
    for sym in range(desc.nsym):
        kept = alloc.beats[sym * per_symbol:sym * per_symbol + desc.layers + received]
        kept[-1].last = 1
        beats += kept
    alloc.beats = beats


def with_apriori(alloc, la):
    """The same allocation with other a priori bytes on the same beats."""
    copy = alloc.clone()
    copy.la = la
    copy.apr_beats = apr_stream_beats(copy.desc, la)
    return copy


class RecordWatch:
    """Counts QR's record takes and the cycles in which the look-ahead unit has no free record, from the two
    signals of that handshake, and notes every take in a cycle without a free record."""

    def __init__(self, dut):
        self.dut = dut
        self.full_cycles = 0
        self.takes = 0
        self.refused = []

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            free = int(dut.la_qr_free.value)
            take = int(dut.qr_la_take.value)
            self.full_cycles += not free
            self.takes += take
            if take and not free:
                self.refused.append(now())


def watch_records(env):
    assert has_port(env.dut, "la_qr_free") and has_port(env.dut, "qr_la_take"), \
        "the design has no look-ahead record handshake (la_qr_free, qr_la_take), so a full record store cannot arise"
    watch = RecordWatch(env.dut)
    env.spawn(watch.run())
    return watch


async def wait_quiet(env, cycles=QUIET, limit=5000):
    """Waits until the input stream has taken no beat for the given cycles."""
    seen = env.driver.accepted
    quiet = waited = 0
    while quiet < cycles:
        await ClockCycles(env.dut.clk, 10)
        waited += 10
        assert waited < limit, "the input stream never stopped"
        quiet = quiet + 10 if env.driver.accepted == seen else 0
        seen = env.driver.accepted


def latency_from(alloc, index, arrival):
    return alloc.llr_cycles[(index + 1) * alloc.desc.re_bytes - 1] - arrival


# TESTS
async def late_apr_case(dut, order):
    """Two groups of 4-layer QPSK soft REs at group 12 and cap 4. The decoder holds the a priori beat of REs 10
    and 11 until 300 cycles after their group's pilot beat, so the group has left QR before the REs are
    complete. Both must leave within 4 C + 200 cycles of that beat."""
    env = Env(dut, descent=DESCENT)
    await env.start()
    samples = {}
    env.spawn(watch_ports(env, samples))
    alloc = soft(env, 1, layers=4, qm=2, group=12, order=order, nprb=2, snr_db=10)
    late = (10, 11)
    held = min(position for position, beat in enumerate(alloc.apr_beats) if set(beat.carries) & set(late))

    async def hold(position):
        if position != held:
            return
        while 0 not in alloc.rx_cycle:
            await ClockCycles(dut.clk, 1)
        await ClockCycles(dut.clk, max(1, alloc.rx_cycle[0] + LATE_APR - now()))

    await env.submit(alloc)
    decoder = env.spawn(env.send_apr(alloc, before_beat=hold))
    await env.send(alloc)
    await decoder
    await env.drain()
    env.sb.check_all()

    pilot = alloc.rx_cycle[0]
    stalled = sum(sample.stalled for sample in samples.values())
    latencies = {index: latency_from(alloc, index, alloc.apr_settle[index]) for index in late}
    env.log.info(f"{ORDERS[order]} order: a priori of REs {late} taken {alloc.apr_settle[late[0]] - pilot} cycles "
                 f"after the pilot, their received vectors at {[alloc.rx_cycle[i] - pilot for i in late]}; latency "
                 f"from the a priori beat {latencies} against {bound(alloc.desc)}")
    env.finish()

    assert all(alloc.apr_settle[index] - pilot > QR_LEAVE_MAX for index in late), \
        "the a priori beat came before the group could have left QR"
    assert all(alloc.apr_settle[index] > alloc.rx_cycle[index] for index in late), \
        "a late RE's received vector came after its a priori bytes"
    assert stalled == 0, f"an output stalled in {stalled} cycles"
    records = {record.index: record.latency for record in env.sb.records if record.index in late}
    assert records == latencies, f"scoreboard timed the late REs as {records}, from the a priori beat {latencies}"
    check_timed(env, [alloc])


@cocotb.test()
async def test_lookahead_late_apr_natural(dut):
    """A priori bytes of a soft RE after its group has left QR, natural order."""
    await bounded(dut, late_apr_case(dut, 0), 20_000)


@cocotb.test()
async def test_lookahead_late_apr_sorted(dut):
    """A priori bytes of a soft RE after its group has left QR, sorted order."""
    await bounded(dut, late_apr_case(dut, 1), 20_000)


@cocotb.test()
async def test_lookahead_late_apr_residual(dut):
    """A priori bytes of a soft RE after its group has left QR, minimum-residual order."""
    await bounded(dut, late_apr_case(dut, 2), 20_000)


def interleaved(env):
    """Hard and soft allocations of every rank and order mode, the soft ones at AVG = CAP = L, so a soft RE ends
    at its first leaf on L nodes whatever its a priori bytes are and lends the pool nothing. The soft ones run at
    5 dB with whole-unit LLRs (F = 0), where the a priori bytes move their LLRs below the clip level."""
    weak = dict(snr_db=5, frac=0)
    return [
        hard(env, 1, layers=4, qm=4, group=4, order=2, avg=32, cap=64, nprb=2),
        soft(env, 2, layers=4, qm=2, group=4, order=2, **weak),
        hard(env, 3, layers=2, qm=6, group=12, order=1, avg=32, cap=64),
        soft(env, 4, layers=3, qm=4, group=6, order=0, **weak),
        hard(env, 5, layers=1, qm=2, group=12, order=0, avg=8, cap=16),
        soft(env, 6, layers=2, qm=2, group=12, order=2, post=True, **weak),
        hard(env, 7, layers=4, qm=2, group=4, order=2, avg=16, cap=32),
    ]


def timeline(allocs):
    """Per allocation the cycles of its beats on both streams and of its LLR bytes, from the first beat of the
    run."""
    start = allocs[0].first_cycle
    return [([cycle - start for cycle in alloc.beat_cycles], [cycle - start for cycle in alloc.apr_beat_cycles],
             [cycle - start for cycle in alloc.llr_cycles]) for alloc in allocs]


async def line_rate_run(env, allocs):
    await env.start()
    samples = {}
    env.spawn(watch_ports(env, samples))
    await env.run(allocs)
    env.finish()
    stalled = sum(sample.stalled for sample in samples.values())
    assert stalled == 0, f"an output stalled in {stalled} cycles"
    check_timed(env, allocs)
    return env


@cocotb.test()
async def test_lookahead_hard_unchanged(dut):
    """Hard and soft allocations interleaved at line rate, run twice from reset with the same beats in the same
    cycles, the second time with every soft a priori byte negated. Every hard RE must leave within its bound with
    the same LLRs, status beat and cycles both times, while the soft REs' LLRs change."""
    async def body():
        env = Env(dut, descent=DESCENT)
        first = interleaved(env)
        await line_rate_run(env, first)
        second = [with_apriori(alloc, [[-value for value in values] for values in alloc.la]) if alloc.desc.soft
                  else alloc.clone() for alloc in first]
        await line_rate_run(Env(dut, descent=DESCENT), second)

        # Same stimulus in the same cycles
        first_times, second_times = timeline(first), timeline(second)
        for alloc, (beats, apr, _), (beats_again, apr_again, _) in zip(first, first_times, second_times):
            assert beats == beats_again and apr == apr_again, \
                f"allocation {alloc.desc.alloc_num}: the inputs were taken in other cycles the second time"

        # Hard REs unchanged, soft REs changed
        changed = 0
        for alloc, again, times, times_again in zip(first, second, first_times, second_times):
            number = alloc.desc.alloc_num
            if alloc.desc.soft:
                changed += alloc.llr != again.llr
                continue
            assert alloc.llr == again.llr, f"hard allocation {number}: LLRs changed with the soft a priori bytes"
            assert alloc.stat == again.stat, f"hard allocation {number}: status changed with the soft a priori bytes"
            assert times[2] == times_again[2], \
                f"hard allocation {number}: LLR bytes left in other cycles with the soft a priori bytes"
        soft_count = sum(alloc.desc.soft for alloc in first)
        hard_res = sum(len(searched(alloc)) for alloc in first if not alloc.desc.soft)
        dut._log.info(f"{hard_res} hard REs unchanged; {changed} of {soft_count} soft allocations changed their LLRs")
        assert changed == soft_count, "negating the a priori bytes left a soft allocation's LLRs unchanged"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_lookahead_short_group(dut):
    """LA4: nine symbols of a soft allocation, 4-layer QPSK at group 12 in minimum-residual order, each ending
    with tlast after RE 5 of its first group, so RE 11, the last RE of a group that QR took, is erased, and the
    second group never reaches QR. Two more soft allocations follow, and every RE is checked against the model.
    Nine cut groups are more than the unit's records, so a record that the erased last RE does not free
    would hang the block."""
    async def body():
        env = Env(dut, descent=DESCENT)
        await env.start()
        settings = dict(avg=16, cap=32, snr_db=8)
        broken = soft(env, 1, layers=4, qm=2, group=12, order=2, nprb=2, nsym=9, **settings)
        after = [soft(env, 2, layers=2, qm=4, group=4, order=0, nprb=2, **settings),
                 soft(env, 3, layers=3, qm=2, group=6, order=1, nsym=2, **settings)]
        cut_symbols(broken, 6)
        allocs = [broken] + after
        view = apply_view(allocs, [beat for alloc in allocs for beat in alloc.beats])
        per_symbol = broken.desc.re_per_sym
        expected = {sym * per_symbol + index for sym in range(broken.desc.nsym) for index in range(6, per_symbol)}
        assert view.short == broken.desc.nsym, f"{view.short} SHORT events, {broken.desc.nsym} planned"
        assert broken.erased == expected and not any(alloc.erased for alloc in after), "erasures not as planned"
        assert broken.desc.nsym > LA_RECORDS

        await env.run(allocs)
        await env.check_counters(err_events=view.short, err_bits=ERR_SHORT)
        env.finish()

        erased_last = [sym * per_symbol + broken.desc.group - 1 for sym in range(broken.desc.nsym)]
        assert all(broken.stat[index]["eras"] for index in erased_last), "the last RE of a cut group was not erased"
        checked = sum(len(searched(alloc)) for alloc in allocs)
        dut._log.info(f"{len(broken.erased)} REs erased in {broken.desc.nsym} cut symbols, {checked} searched REs "
                      f"checked against the model")
        check_timed(env, allocs)
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_lookahead_records_full(dut):
    """LA3: the decoder holds the a priori beat of RE 3, the last RE of the first group, of a soft allocation at
    group 4 in minimum-residual order. REs 0 to 2 leave, and the REs behind RE 3 fill the admission window with
    every group from the first one on, so QR takes all LA_RECORDS records and must hold its acceptance of the next
    group. Once the input has stopped the beat is released, and every RE must leave and match the model."""
    async def body():
        env = Env(dut, descent=DESCENT)
        await env.start()
        records = watch_records(env)
        alloc = soft(env, 1, layers=4, qm=4, group=4, order=2, nprb=5, avg=16, cap=32)
        held = min(position for position, beat in enumerate(alloc.apr_beats) if 3 in beat.carries)
        release = Event()

        async def hold(position):
            if position == held:
                await release.wait()

        await env.submit(alloc)
        decoder = env.spawn(env.send_apr(alloc, before_beat=hold))
        sender = env.spawn(env.send(alloc))
        await wait_quiet(env)
        takes, full = records.takes, records.full_cycles
        free = int(dut.la_qr_free.value)
        received = len(alloc.rx_cycle)
        left = len(env.sb.llr_bytes) // alloc.desc.re_bytes
        dut._log.info(f"input held with {received} REs received and {left} left, {takes} records taken, no free "
                      f"record in {full} cycles")
        release.set()
        await decoder
        await sender
        await env.drain()
        env.finish()

        assert takes == LA_RECORDS, f"{takes} records taken while the a priori beat was held, {LA_RECORDS} expected"
        assert not free and full >= QUIET, "the record store was not full while the input was held"
        assert received < alloc.desc.num_re, "the input was never held"
        assert left == 3, f"{left} REs left while RE 3 waited for its a priori beat, 3 expected"
        assert not records.refused, f"QR took a record without a free one at cycles {records.refused[:4]}"
        assert records.takes == alloc.desc.num_re // alloc.desc.group, f"{records.takes} records taken in all"
        check_timed(env, [alloc])
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_lookahead_line_rate_group4(dut):
    """LA3 at line rate: four back-to-back soft allocations of two symbols at 4 layers, 256-QAM and group 4 with
    the recommended settings (minimum-residual order), both input streams always valid and the sinks always
    ready. Every RE is checked against the model and timed, and the sustained rate between the first beats of
    the second and fourth copies must stay within 4.19 cycles per RE."""
    async def body():
        env = Env(dut, descent=DESCENT)
        await env.start()
        records = watch_records(env) if has_port(dut, "la_qr_free") else None
        settings = dict(RECOMMENDED, soft=True, apr_frac=3)
        copies = [env.make(Desc(nprb=12, nsym=2, layers=4, qm=8, group=4, alloc_num=index, **settings), snr_db=20)
                  for index in range(4)]
        await env.run(copies)
        env.finish()

        sustained = (copies[3].first_cycle - copies[1].first_cycle) / (2 * copies[0].desc.num_re)
        note = "no record handshake in the design" if records is None else \
            f"{records.takes} records taken, no free record in {records.full_cycles} cycles"
        dut._log.info(f"sustained {sustained:.3f} cycles per RE against {CYCLES_PER_RE_TARGET}; {note}")
        assert records is None or not records.refused, f"QR took a record without a free one at {records.refused[:4]}"
        assert sustained <= CYCLES_PER_RE_TARGET, f"sustained {sustained:.3f} cycles per RE"
        check_timed(env, copies)
    await bounded(dut, body(), 200_000)
