from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from hsd_env import (ERR_BADDESC, ERR_MISORDER, ERR_NOTLAST, ERR_QFULL, ERR_SHORT, QUEUE_DEPTH, REG_CTRL,
                     REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3, REG_ERR, REG_ERR_COUNT, REG_POOL_MAX, REG_PUSH,
                     REG_STATUS, Alloc, Beat, Desc, Env, apply_view, bounded, ingest_view, misorder_trial, now,
                     set_arrivals)


def position_of(alloc, index):
    return next(pos for pos, beat in enumerate(alloc.beats) if beat.re == index)


def symbol_end(alloc, sym):
    return position_of(alloc, (sym + 1) * alloc.desc.re_per_sym - 1)


def short_symbol(alloc, position):
    """tlast on the beat at position, and the rest of its symbol never sent."""
    sym = (alloc.beats[position].user >> 3) & 15
    end = symbol_end(alloc, sym)
    alloc.beats[position] = replace(alloc.beats[position], last=1)
    del alloc.beats[position + 1:end + 1]


def missing_tlast(alloc, sym):
    end = symbol_end(alloc, sym)
    alloc.beats[end] = replace(alloc.beats[end], last=0)


def misordered(alloc, position, following):
    """A beat of kind 5 at position, then `following` beats of the same symbol, then the next symbol."""
    sym = (alloc.beats[position].user >> 3) & 15
    end = symbol_end(alloc, sym)
    kept = alloc.beats[position:position + following]
    assert not any(beat.last for beat in kept)
    stray = Beat(alloc.beats[position].data, 5 | sym << 3, 0)
    alloc.beats[position:end + 1] = [stray] + kept


@cocotb.test()
async def test_counters_after_errors(dut):
    """A mixed run with a short symbol, missing tlast, misordered beats, a skipped allocation, bad pushes and a
    full queue, then every counter and ERR against the status stream, the model and the ingest rules."""
    async def body():
        env = Env(dut)
        await env.start()
        plan = [
            dict(layers=4, qm=8, group=4, nsym=2, avg=64, cap=128, snr=14),
            dict(layers=2, qm=4, group=4, nsym=2, avg=16, cap=32, snr=16),
            dict(layers=3, qm=6, group=6, nsym=2, avg=48, cap=96, snr=18),
            dict(layers=4, qm=4, group=4, nsym=3, avg=32, cap=64, snr=12),
            dict(layers=1, qm=2, group=12, nsym=1, avg=4, cap=8, snr=10),
            dict(layers=2, qm=8, group=4, nsym=1, unlimited=True, radius=0, stat_en=False, snr=22),
            dict(layers=4, qm=6, group=12, nprb=2, order=1, avg=64, cap=256, snr=12),
            dict(layers=1, qm=4, group=6, avg=4, cap=8, snr=8),
            dict(layers=3, qm=2, group=4, unlimited=True, radius=1, snr=6),
            dict(layers=4, qm=8, group=4, avg=128, cap=128, snr=10),
            dict(layers=2, qm=6, group=4, nsym=2, avg=24, cap=48, snr=15),
            dict(layers=4, qm=2, group=6, nsym=2, avg=16, cap=32, snr=9),
            dict(layers=2, qm=2, group=12, avg=8, cap=16, snr=5),
            dict(layers=4, qm=4, group=4, avg=8, cap=8, snr=12),
            dict(layers=3, qm=8, group=12, order=1, avg=64, cap=512, snr=18),
            dict(layers=4, qm=8, group=4, avg=64, cap=512, snr=20),
        ]
        allocs = []
        for index, fields in enumerate(plan):
            fields = dict(fields)
            snr = fields.pop("snr")
            allocs.append(env.make(Desc(alloc_num=100 + index, **fields), snr_db=snr))
        assert len(allocs) == QUEUE_DEPTH

        # Stream errors
        short_symbol(allocs[1], position_of(allocs[1], 5))
        missing_tlast(allocs[2], 0)
        misordered(allocs[3], position_of(allocs[3], 18), 3)
        allocs[4].beats = []
        last_column = position_of(allocs[10], 8) - 1
        short_symbol(allocs[10], last_column)
        short_symbol(allocs[11], position_of(allocs[11], 15))
        missing_tlast(allocs[12], 0)
        view = apply_view(allocs, [beat for alloc in allocs for beat in alloc.beats])
        assert view.skipped[4] and sum(view.skipped) == 1 and view.closed == 0
        assert (view.short, view.notlast, view.dropped) == (3, 2, 4), (view.short, view.notlast, view.dropped)

        # Bad pushes, then a full queue
        await env.push(Desc(layers=0), expect_error=True)
        await env.push(Desc(cap=600), expect_error=True)
        for alloc in allocs:
            await env.submit(alloc)
        await env.push(Desc(alloc_num=200), expect_error=True)
        await env.push(Desc(qm=5, alloc_num=201), expect_error=True)
        push_events = 2 + 1 + 2

        for alloc in allocs:
            await env.send(alloc)
        await env.drain()

        # The counters are read and compared before the LLR check fails the test, so both are reported
        events = push_events + view.misorder_events + view.short + view.notlast
        wrong = await env.counter_mismatches(
            err_events=events, err_bits=ERR_BADDESC | ERR_QFULL | ERR_MISORDER | ERR_SHORT | ERR_NOTLAST)
        counts = env.sb.counts
        erased = sum(len(alloc.erased) for alloc in allocs)
        dut._log.info(f"{counts['res']} REs, {erased} erased, {counts['exh']} ended by the grant, {counts['cap']} "
                      f"by the cap, {counts['cut']} cut")
        free, lent = await env.read_pool()
        held = (await env.apb.read(REG_STATUS) >> 8) & 0x1F
        env.finish()
        assert not wrong, "counters: " + "; ".join(wrong)
        nlim = sum(stat["nlim"] for alloc in allocs if alloc.desc.stat_en for stat in alloc.stat)
        assert nlim == 0, f"{nlim} unlimited REs reached the node limit"
        assert lent == 0, f"{lent} nodes still lent with the block idle"
        assert held == 0, f"{held} queue entries still held"
        assert counts["exh"] and counts["cap"], "no RE ended by the grant or the cap"
    await bounded(dut, body(), 300_000)


# CASES WHERE EVENTS MEET
async def read_errors(env):
    return await env.apb.read(REG_ERR), await env.apb.read(REG_ERR_COUNT)


async def expect_errors(env, bits, events, where):
    err, count = await read_errors(env)
    assert (err, count) == (bits, events), \
        f"{where}: ERR 0x{err:02x}, ERR_COUNT {count}, expected 0x{bits:02x} and {events}"


def stray_beats(count, user=1 << 3):
    """Column beats without the flag, which ingest drops one a cycle outside an allocation."""
    return [Beat(0x5A5A0000 + index, user, 0) for index in range(count)]


@cocotb.test()
async def test_dropped_tlast(dut):
    """Dropped beats that carry tlast count as MISORDER alone and end no symbol."""
    async def body():
        env = Env(dut)
        await env.start()

        # The symbol's last beat replaced by a misordered beat with tlast
        cut_end = env.make(Desc(nprb=1, nsym=2, layers=2, qm=4, avg=16, cap=32, alloc_num=30), snr_db=18)
        end = symbol_end(cut_end, 0)
        cut_end.beats[end] = Beat(cut_end.beats[end].data, 5, 1)

        # A misordered beat in symbol 0, so the symbol's tlast beat is dropped with the rest
        cut_mid = env.make(Desc(nprb=1, nsym=2, layers=3, qm=2, group=6, avg=16, cap=32, alloc_num=31), snr_db=18)
        position = position_of(cut_mid, 2)
        cut_mid.beats.insert(position, Beat(cut_mid.beats[position].data, 5, 0))

        allocs = [cut_end, cut_mid]
        stray = [Beat(0x1234, 1 << 3, 1)]
        view = apply_view(allocs, stray + [beat for alloc in allocs for beat in alloc.beats])
        assert (view.short, view.notlast, view.closed) == (0, 0, 0)
        assert not any(view.skipped) and all(view.started)
        dut._log.info(f"{view.dropped} beats dropped, three of them with tlast")

        for alloc in allocs:
            await env.submit(alloc)
        steps = [("a stray beat with tlast", None, stray)] + [
            (f"allocation {alloc.desc.alloc_num}", alloc, alloc.beats) for alloc in allocs]
        await send_steps(env, allocs, steps)
        await finish_with_misorder(env, view.misorder_events)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_close_after_dropping(dut):
    """Dropping after a misordered beat runs through the tlast of the last symbol, so the allocation stays open
    and the next flagged beat closes it with no further MISORDER event."""
    async def body():
        env = Env(dut)
        await env.start()
        open_end = env.make(Desc(nprb=1, layers=1, qm=6, avg=8, cap=16, alloc_num=32), snr_db=18)
        position = position_of(open_end, 7)
        open_end.beats.insert(position, Beat(open_end.beats[position].data, 5, 0))
        after = env.make(Desc(nprb=1, layers=2, qm=2, avg=8, cap=16, alloc_num=33), snr_db=18)
        allocs = [open_end, after]
        view = apply_view(allocs, [beat for alloc in allocs for beat in alloc.beats])
        assert (view.short, view.notlast, view.closed, view.closed_running, view.dropped) == (0, 0, 1, 0, 7)

        for alloc in allocs:
            await env.submit(alloc)
        await send_steps(env, allocs, [(f"allocation {alloc.desc.alloc_num}", alloc, alloc.beats)
                                       for alloc in allocs])
        await finish_with_misorder(env, view.misorder_events)
    await bounded(dut, body(), 100_000)


async def send_steps(env, allocs, steps):
    """Sends each step's beats and compares ERR_COUNT after it with the ingest view of the beats so far."""
    descs = [alloc.desc for alloc in allocs]
    sent, wrong = [], []
    for name, alloc, beats in steps:
        await env.driver.send(beats, alloc)
        sent += beats
        await ClockCycles(env.dut.clk, 50)
        expected = ingest_view(descs, sent).misorder_events
        _, count = await read_errors(env)
        if count != expected:
            wrong.append(f"after {name} ERR_COUNT {count}, expected {expected}")
    assert not wrong, "; ".join(wrong)


async def finish_with_misorder(env, events):
    """Drains, checks every output and compares the counters, with MISORDER the only ERR bit."""
    await env.drain()
    env.finish()
    await env.check_counters(err_events=events, err_bits=ERR_MISORDER)


# DROPPING PAST THE LAST SYMBOL
def lose_column(alloc, sym, group, layer):
    """Removes one channel column, so the beat after it is misordered."""
    desc = alloc.desc
    first_re = sym * desc.re_per_sym + group * desc.group
    del alloc.beats[position_of(alloc, first_re) - desc.layers + layer]


def surplus_beats(kinds, last_at=None):
    """Unflagged channel-column beats of the given (kind, symbol) pairs, with tlast on beat last_at."""
    return [Beat(0x3C3C0000 + index, kind | sym << 3, int(index == last_at))
            for index, (kind, sym) in enumerate(kinds)]


async def take_all(env, beats, limit):
    """Sends beats back to back and returns the cycle each was taken in. Fails when they are not all taken within
    limit cycles."""
    record = Alloc(desc=Desc(), res=[])
    sender = env.spawn(env.driver.send(beats, record))
    start = now()
    while len(record.beat_cycles) < len(beats) and now() - start < limit:
        await ClockCycles(env.dut.clk, 4)
    taken = len(record.beat_cycles)
    if taken < len(beats):
        ready = int(env.dut.s_axis_tready.value)
        status = await env.apb.read(REG_STATUS)
        _, count = await read_errors(env)
        raise AssertionError(f"{taken} of {len(beats)} beats taken in {limit} cycles, then s_axis_tready {ready}, "
                             f"STATUS 0x{status:05x}, ERR_COUNT {count}")
    await sender
    return list(record.beat_cycles)


def check_back_to_back(cycles, first, last, what):
    """Channel-column beats are never held back, so beats first to last go one a cycle behind the beat before."""
    late = [(position, cycles[position] - cycles[position - 1]) for position in range(first, last + 1)
            if cycles[position] != cycles[position - 1] + 1]
    assert not late, f"{what} held back, (position, cycles after the beat before) {late[:6]}"


async def ready_low_cycles(env, cycles):
    low = 0
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
        low += not int(env.dut.s_axis_tready.value)
    return low


async def drop_past_end(env, first, second, surplus, dropped, pending):
    """first loses a beat in its last symbol and is followed by unflagged surplus beats, then second runs in order.
    With pending, second is pushed before anything is sent and the whole stream goes at once. Otherwise second is
    pushed only after every surplus beat has been taken."""
    dut = env.dut
    allocs = [first, second]
    head = first.beats + surplus
    view = apply_view(allocs, head + second.beats)
    assert view.dropped == dropped, f"ingest view drops {view.dropped} beats, {dropped} expected"
    assert (view.short, view.notlast, view.closed, view.closed_running) == (0, 0, 1, 0), view
    assert all(view.started) and not any(view.skipped) and not second.erased
    events = view.misorder_events

    await env.submit(first)
    if pending:
        await env.submit(second)
        cycles = await take_all(env, head + second.beats, 2000)
        set_arrivals(allocs, view, cycles)
        check_back_to_back(cycles, len(first.beats), len(head), "surplus beats and the next flagged beat")
    else:
        cycles = await take_all(env, head, 2000)
        set_arrivals([first], view, cycles)
        check_back_to_back(cycles, len(first.beats), len(head) - 1, "surplus beats")

        # Still open, so ready with no beat offered
        low = await ready_low_cycles(env, 32)
        await expect_errors(env, ERR_MISORDER, events, "after the surplus beats")
        assert low == 0, f"s_axis_tready low in {low} of 32 cycles after the surplus beats"

        # A push alone drops nothing
        await env.submit(second)
        await ClockCycles(dut.clk, 16)
        await expect_errors(env, ERR_MISORDER, events, "after the push of the next descriptor")
        await env.send(second)
    await finish_with_misorder(env, events)


@cocotb.test()
async def test_drop_to_end_of_last_symbol(dut):
    """Column 1 of a one-symbol allocation is lost, so its twelve received vectors are dropped up to the symbol's
    tlast and twelve surplus column beats follow with no other descriptor pushed. The allocation stays open: every
    surplus beat is taken at once and is one MISORDER event, and the next flagged beat closes it with no further
    event and starts the next allocation."""
    async def body():
        env = Env(dut)
        await env.start()
        first = env.make(Desc(nprb=1, nsym=1, layers=2, qm=4, group=12, avg=16, cap=32, alloc_num=60), snr_db=18)
        lose_column(first, 0, 0, 1)
        assert len(first.beats) == 13 and first.beats[1].user & 7 == 4
        surplus = surplus_beats([(1 + index % 3, 0) for index in range(12)])
        second = env.make(Desc(nprb=1, layers=2, qm=4, group=4, avg=16, cap=32, alloc_num=61), snr_db=18)
        await drop_past_end(env, first, second, surplus, dropped=12 + 12, pending=False)
        assert first.erased == set(range(12))
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_drop_to_end_from_later_symbol(dut):
    """As above, with the drop starting in symbol 1 of two, so symbol 1's second group is dropped too. Column 0 of
    the same symbol and of symbol 0, and column 0 with symbol index 2 past NSYM, do not end the drop."""
    async def body():
        env = Env(dut)
        await env.start()
        first = env.make(Desc(nprb=1, nsym=2, layers=2, qm=4, group=6, avg=16, cap=32, alloc_num=62), snr_db=18)
        lose_column(first, 1, 0, 1)
        kinds = [(1, 1), (2, 1), (3, 1), (0, 1), (1, 1), (0, 0), (2, 1), (0, 2), (3, 1), (0, 1), (1, 1), (2, 1)]
        surplus = surplus_beats(kinds, last_at=6)
        second = env.make(Desc(nprb=1, layers=3, qm=2, group=6, avg=16, cap=32, alloc_num=63), snr_db=18)
        await drop_past_end(env, first, second, surplus, dropped=6 + 2 + 6 + 12, pending=False)
        assert first.erased == set(range(12, 24))
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_drop_to_end_with_next_pending(dut):
    """The one-symbol case with the next descriptor already pending and the whole stream sent at once. Unflagged
    surplus beats, column 0 of symbol 0 and one with tlast among them, are dropped as MISORDER events and never
    start the pending allocation, and its flagged beat closes the open one and starts it."""
    async def body():
        env = Env(dut)
        await env.start()
        first = env.make(Desc(nprb=1, nsym=1, layers=2, qm=4, group=12, avg=16, cap=32, alloc_num=64), snr_db=18)
        lose_column(first, 0, 0, 1)
        kinds = [(1, 0), (2, 0), (0, 0), (3, 0), (1, 0), (0, 0), (2, 0), (3, 0), (1, 0), (0, 0), (2, 0), (3, 0)]
        surplus = surplus_beats(kinds, last_at=7)
        second = env.make(Desc(nprb=1, layers=2, qm=4, group=4, avg=16, cap=32, alloc_num=65), snr_db=18)
        await drop_past_end(env, first, second, surplus, dropped=12 + 12, pending=True)
        assert first.erased == set(range(12))
    await bounded(dut, body(), 100_000)


def cut_after(alloc, index):
    """Keeps the beats up to the received vector of RE index, so the allocation stays open."""
    del alloc.beats[position_of(alloc, index) + 1:]


@cocotb.test()
async def test_close_by_later_descriptor(dut):
    """A flagged beat that closes an open allocation and matches the descriptor after next: the close and the
    skip are one MISORDER event each."""
    async def body():
        env = Env(dut)
        await env.start()
        opened = env.make(Desc(nprb=2, nsym=2, layers=4, qm=4, avg=32, cap=64, alloc_num=40), snr_db=16)
        skipped = env.make(Desc(nprb=1, layers=2, qm=6, avg=16, cap=32, alloc_num=41), snr_db=16)
        matched = env.make(Desc(nprb=1, layers=3, qm=4, group=6, avg=24, cap=48, alloc_num=42), snr_db=16)
        normal = env.make(Desc(nprb=1, layers=1, qm=8, group=12, avg=8, cap=16, alloc_num=43), snr_db=16)
        cut_after(opened, 9)
        skipped.beats = []
        allocs = [opened, skipped, matched, normal]
        view = apply_view(allocs, [beat for alloc in allocs for beat in alloc.beats])
        assert view.closed_running == 1 and view.skipped == [False, True, False, False] and view.dropped == 0
        assert view.misorder_events == 2

        for alloc in allocs:
            await env.submit(alloc)
        for alloc in allocs:
            await env.send(alloc)
        await finish_with_misorder(env, view.misorder_events)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_skip_several(dut):
    """Three descriptors skipped by one flagged beat, then an open allocation closed with three skipped, then one
    closed by a flagged beat that matches nothing. ERR_COUNT is read after each step."""
    async def body():
        env = Env(dut)
        await env.start()
        small = dict(nprb=1, layers=2, qm=4, avg=16, cap=32)
        steps = []

        def step(count, open_until=None, skipped=0):
            """count allocations; the first is cut after RE open_until when given, and the next skipped are
            never sent."""
            first = 50 + sum(len(allocs) for allocs in steps)
            allocs = [env.make(Desc(alloc_num=first + index, **small), snr_db=15) for index in range(count)]
            if open_until is not None:
                cut_after(allocs[0], open_until)
            for alloc in allocs[1:1 + skipped]:
                alloc.beats = []
            steps.append(allocs)
            return allocs

        # Three skipped with no allocation open, then an open allocation closed with three skipped
        step(5, skipped=3)
        step(5, open_until=6, skipped=3)

        # An open allocation closed by a flagged beat of no pending descriptor, which is dropped with its followers
        third = step(2, open_until=3)
        foreign = env.make(Desc(alloc_num=250, **small), snr_db=15)
        third[0].beats += foreign.beats[:4]

        allocs, beats, expected = [], [], []
        for step in steps:
            allocs += step
            beats += [beat for alloc in step for beat in alloc.beats]
            expected.append(ingest_view([alloc.desc for alloc in allocs], beats).misorder_events)
        view = apply_view(allocs, beats)
        assert expected == [3, 3 + 4, 3 + 4 + 2 + 3], expected
        assert view.misorder_events == expected[-1]

        for step, events in zip(steps, expected):
            for alloc in step:
                await env.submit(alloc)
            for alloc in step:
                await env.send(alloc)
            await env.drain()
            await expect_errors(env, ERR_MISORDER, events, f"after {len(env.sb.expected)} allocations")
        await finish_with_misorder(env, expected[-1])
    await bounded(dut, body(), 150_000)


@cocotb.test()
async def test_errors_meet_in_one_cycle(dut):
    """A refused push on a full queue lands among stray beats dropped one a cycle, so three events meet."""
    async def body():
        env = Env(dut)
        await env.start()
        for index in range(QUEUE_DEPTH):
            await env.push(Desc(alloc_num=index))
        record = Alloc(desc=Desc(), res=[])
        count = 300
        sender = env.spawn(env.driver.send(stray_beats(count), record))
        await ClockCycles(dut.clk, 100)
        await env.push(Desc(layers=0, alloc_num=99), expect_error=True)
        push_edge = env.apb.last_edge
        await sender
        taken = set(record.beat_cycles)
        assert all(push_edge + offset in taken for offset in range(-8, 9)), \
            f"stray beats were not taken in every cycle around the push at {push_edge}"
        await expect_errors(env, ERR_MISORDER | ERR_BADDESC | ERR_QFULL, count + 2, "after the stray beats")
        env.finish()
    await bounded(dut, body(), 20_000)


async def completion_trial(env, offset, fill, access):
    """Pushes fill small allocations, sends the first and holds its tlast beat. Releases it and runs access() so
    that it lands at the given offset from the release. Returns the edge distance from the tlast transfer to the
    access, and the access's result."""
    dut = env.dut
    await env.reset()
    await env.apb.write(REG_CTRL, 1)
    allocs = [env.make(Desc(nprb=1, layers=1, qm=2, avg=4, cap=8, stat_en=False, alloc_num=index), snr_db=20)
              for index in range(fill)]
    for alloc in allocs:
        await env.submit(alloc)
    for offset_word, word in zip((REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3), Desc(alloc_num=200).words()):
        await env.apb.write(offset_word, word)
    env.llr.hold_last = True
    await env.send(allocs[0])
    waited = 0
    while not (env.llr.pending is not None and env.llr.pending[2]):
        await RisingEdge(dut.clk)
        waited += 1
        assert waited < 2000, "the first allocation's tlast beat never came"
    assert await env.queue_held() == fill

    async def release():
        await ClockCycles(dut.clk, 4)
        env.llr.hold_last = False

    releaser = env.spawn(release())
    if offset:
        await ClockCycles(dut.clk, offset)
    result = await access()
    edge = env.apb.last_edge
    await releaser
    await ClockCycles(dut.clk, 20)
    assert hasattr(allocs[0], "llr"), "the first allocation did not complete"
    return edge - allocs[0].llr_cycles[-1], result


async def completion_sweep(env, fill, read, write):
    """Runs completion trials with a STATUS read and with a write at each offset. Returns both results by
    distance from the tlast transfer, and checks that the read changes exactly once."""
    reads, writes = {}, {}
    for offset in range(0, 12):
        distance, value = await completion_trial(env, offset, fill, read)
        reads[distance] = value
        distance, value = await completion_trial(env, offset, fill, write)
        writes[distance] = value
    await env.reset()
    env.log.info(f"STATUS read by distance from the tlast transfer {sorted(reads.items())}")
    env.log.info(f"pslverr of the write by distance from the tlast transfer {sorted(writes.items())}")
    assert reads.keys() == writes.keys(), "the read and write trials landed at different distances"
    before = reads[min(reads)]
    assert len(set(reads.values())) == 2, f"the trials missed the completion: {reads}"
    changed = min(distance for distance, value in reads.items() if value != before)
    assert all((value != before) == (distance >= changed) for distance, value in reads.items()), reads
    return reads, writes, changed


@cocotb.test()
async def test_push_meets_completion(dut):
    """A push on a full queue refused in the cycle the oldest allocation completes, and taken from the cycle in
    which STATUS first shows the freed entry."""
    async def body():
        env = Env(dut)
        await env.start()

        async def entries():
            return await env.queue_held()

        async def push():
            return (await env.apb._access(REG_PUSH, True, 1))[1]

        reads, pushes, freed = await completion_sweep(env, QUEUE_DEPTH, entries, push)
        assert set(reads.values()) == {QUEUE_DEPTH, QUEUE_DEPTH - 1}, reads
        wrong = {distance: refused for distance, refused in pushes.items()
                 if refused != (reads[distance] == QUEUE_DEPTH)}
        assert not wrong, (f"pushes disagree with STATUS read in the same cycle at distances {wrong} "
                           f"(pslverr shown; STATUS first shows the freed entry {freed} cycles after tlast)")
        env.finish()
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_pool_max_meets_completion(dut):
    """A write of POOL_MAX refused in the cycle the last allocation completes, and taken from the cycle in which
    STATUS.BUSY first reads 0."""
    async def body():
        env = Env(dut)
        await env.start()

        async def busy():
            return await env.apb.read(REG_STATUS) & 1

        async def pool_max():
            return (await env.apb._access(REG_POOL_MAX, True, 2048))[1]

        reads, writes, idle = await completion_sweep(env, 1, busy, pool_max)
        assert set(reads.values()) == {0, 1}, reads
        wrong = {distance: refused for distance, refused in writes.items() if refused != reads[distance]}
        assert not wrong, (f"POOL_MAX writes disagree with STATUS.BUSY read in the same cycle at distances {wrong} "
                           f"(pslverr shown; BUSY first reads 0 {idle} cycles after tlast)")
        env.finish()
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_enable_meets_beat(dut):
    """A beat in the cycle of a CTRL write is taken under the old ENABLE and counted, and the new one holds from
    the next cycle."""
    async def body():
        env = Env(dut)
        await env.start()
        await env.push(Desc(alloc_num=1))
        record = Alloc(desc=Desc(), res=[])
        sender = env.spawn(env.driver.send(stray_beats(400), record))
        await ClockCycles(dut.clk, 40)
        await env.apb.write(REG_CTRL, 0)
        off_edge = env.apb.last_edge
        await ClockCycles(dut.clk, 30)
        before = len(record.beat_cycles)
        assert record.beat_cycles[-1] == off_edge, \
            f"last beat taken at edge {record.beat_cycles[-1]}, CTRL written at edge {off_edge}"
        await expect_errors(env, ERR_MISORDER, before, "with ENABLE at 0")
        await env.apb.write(REG_CTRL, 1)
        on_edge = env.apb.last_edge
        await ClockCycles(dut.clk, 30)
        assert record.beat_cycles[before] == on_edge + 1, \
            f"first beat taken at edge {record.beat_cycles[before]} after ENABLE set at edge {on_edge}"
        await sender
        await expect_errors(env, ERR_MISORDER, 400, "after every stray beat")
        env.finish()
    await bounded(dut, body(), 20_000)


@cocotb.test()
async def test_count_read_meets_event(dut):
    """A read of ERR_COUNT in the cycle its event sets ERR returns the count before the event."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)

        async def read_count():
            return await env.apb.read(REG_ERR_COUNT)

        offsets = set()
        for beat_delay in range(0, 8):
            set_edge, read_edge, count = await misorder_trial(env, beat_delay, read_count, settle=3)
            assert set_edge is not None, "the stray beat did not set MISORDER"
            assert await read_count() == 1, "ERR_COUNT after one stray beat"
            offset = read_edge - set_edge
            offsets.add(offset)
            assert count == int(offset > 0), f"read {offset} cycles after the MISORDER edge gave ERR_COUNT {count}"
        assert 0 in offsets, f"no trial met the set edge, offsets {sorted(offsets)}"
        env.finish()
    await bounded(dut, body(), 30_000)
