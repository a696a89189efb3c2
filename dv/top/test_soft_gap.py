from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer

import hsd_model as model
from hsd_env import (APR_FLAG, ERR_AMISORDER, ERR_ANOTLAST, ERR_ASHORT, ERR_MISORDER, ERR_SHORT, KIND_RX, REG_CTRL,
                     REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3, REG_ERR, REG_ERR_COUNT, REG_ERR_EN, REG_PUSH,
                     REG_ZAPR_COUNT, ZERO_PILOT, Alloc, AprBeat, Beat, Desc, apr_stream_beats, apr_view, bounded,
                     detect, now)
from test_soft import (ERR_ALL, RELEASE_WAITS, apr_runs_ahead, check_registers, erased_res, quiet, run_apr, send_inputs,
                       soft, soft_env)

# With one sphere over all bits, codes 2 and 3 give the same results
SAME_RESULT = {frozenset((2, 3))}


# HELPERS
def records_of(env, alloc):
    return [record for record in env.sb.records if record.alloc is alloc]


def outcome(det):
    return det.llr, det.res.nodes, det.res.ending, list(det.hard)


def changes_result(env, alloc, desc):
    """REs of the allocation whose model result under another descriptor differs in a field the scoreboard
    compares."""
    changed = 0
    for record in records_of(env, alloc):
        if record.det is None:
            continue
        pilot = alloc.pilot(record.index) if desc.order == 2 else ZERO_PILOT
        other = detect(desc, alloc.used[record.index], pilot, record.limit, alloc.apr_taken[record.index])
        changed += outcome(other) != outcome(record.det)
    return changed


def aligned_apriori(byte, frac, frac_a):
    value = max(-127, byte)
    if frac >= frac_a:
        return value << (frac - frac_a)
    shift = frac_a - frac
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def read_raw(byte):
    return int(byte)


def misread_changes(env, alloc):
    """REs of the allocation whose model result would change if an a priori byte of -128 were read as -128."""
    changed = 0
    for record in records_of(env, alloc):
        if record.det is None:
            continue
        pilot = alloc.pilot(record.index) if alloc.desc.order == 2 else ZERO_PILOT
        kept = model.read_apriori
        model.read_apriori = read_raw
        try:
            other = detect(alloc.desc, alloc.used[record.index], pilot, record.limit, alloc.apr_taken[record.index])
        finally:
            model.read_apriori = kept
        changed += outcome(other) != outcome(record.det)
    return changed


async def sample_irq(dut):
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    return int(dut.irq.value)


async def watch_irq(dut, high):
    while True:
        await FallingEdge(dut.clk)
        if int(dut.irq.value):
            high.append(now())


async def push_meeting_beat(env, desc, beat):
    """Pushes the descriptor with the a priori beat offered for the edge that completes the push, and returns
    that edge and the edge that took the beat."""
    dut = env.dut
    for offset, word in zip((REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3), desc.words()):
        await env.apb.write(offset, word)
    access = Event()

    async def offer(position):
        await access.wait()

    apr_task = env.spawn(env.apr.send([beat], before_beat=offer))
    async with env.apb.lock:
        await FallingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = REG_PUSH
        dut.pwrite.value = 1
        dut.pwdata.value = 1
        dut.pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        access.set()
        await FallingEdge(dut.clk)
        ready, error = int(dut.pready.value), int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        pushed = now()
        dut.psel.value = 0
        dut.penable.value = 0
    assert ready and not error, f"push: pready {ready}, pslverr {error}"
    await apr_task
    return pushed, env.sb.apr_log[-1][1]


async def watch_apr_ready(dut, high):
    """Logs every cycle in which s_axis_apr_tready is high at the falling edge."""
    while True:
        await FallingEdge(dut.clk)
        if int(dut.s_axis_apr_tready.value):
            high.append(now())


# MODES
@cocotb.test()
async def test_soft_codes_distinct(dut):
    """Every radius code with POST 0 and 1 at 4 layers and 64-QAM, orders 0 to 2, with a hard allocation of each
    rank and modulation between them, each allocation starting before the one ahead of it has left. Every soft
    allocation must match the model and must contain an RE whose result changes under every other radius code
    (but the equal codes 2 and 3), every other order and the other output mode, so that a setting taken wrongly
    cannot pass."""
    async def body():
        env = await soft_env(dut)
        env.apr.p_gap = 0.2
        env.llr.set_ready(0.8)
        allocs = []
        for radius in range(8):
            for post in (False, True):
                desc = soft(nprb=2, layers=4, qm=6, group=(4, 6, 12)[radius % 3], order=(radius + post) % 3,
                            radius=radius, post=post, frac=3, apr_frac=2, avg=32, cap=128, alloc_num=len(allocs))
                allocs.append(env.make(desc, snr_db=12))
            layers = radius % 4 + 1
            hard = Desc(nprb=1, layers=layers, qm=(2, 4, 6, 8)[radius // 2], radius=7 - radius, order=radius % 3,
                        avg=max(layers, 24), cap=96, alloc_num=len(allocs))
            allocs.append(env.make(hard, snr_db=16))
        await env.run(allocs)
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
        overlap = [previous.llr_cycles[-1] - current.rx_cycle[0] for previous, current in zip(allocs, allocs[1:])]
        env.log.info(f"cycles by which each allocation overlaps the previous one: {overlap}")
        assert min(overlap) > 0, "an allocation started after the previous one had left"

        for alloc in allocs:
            desc = alloc.desc
            if not desc.soft:
                continue
            others = [(f"RADIUS {code}", replace(desc, radius=code)) for code in range(8)
                      if code != desc.radius and frozenset((code, desc.radius)) not in SAME_RESULT]
            others += [(f"ORDER {order}", replace(desc, order=order)) for order in range(3) if order != desc.order]
            others.append((f"POST {int(not desc.post)}", replace(desc, post=not desc.post)))
            same = [name for name, other in others if not changes_result(env, alloc, other)]
            assert not same, (f"allocation {alloc.tag} (RADIUS {desc.radius}, ORDER {desc.order}, POST "
                              f"{int(desc.post)}): {', '.join(same)} would give the same result on every RE")
    await bounded(dut, body(), 400_000)


# A PRIORI STREAM ERRORS
@cocotb.test()
async def test_apr_close_with_skip_and_no_match(dut):
    """A flagged beat inside an open a priori allocation that skips the next soft descriptor counts two AMISORDER
    events, and one that matches no descriptor counts two as well, with one more for every beat dropped behind
    it. The REs without all their bytes and every RE of the skipped allocation leave erased."""
    async def body():
        env = await soft_env(dut)
        first = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, apr_frac=1, alloc_num=21))
        skipped = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=22))
        whole = env.make(soft(nprb=1, layers=2, qm=6, avg=16, cap=64, post=True, apr_frac=3, alloc_num=23))
        cut = env.make(soft(nprb=1, layers=3, qm=4, avg=24, cap=96, apr_frac=2, alloc_num=24))
        last = env.make(soft(nprb=1, layers=1, qm=8, avg=8, cap=32, post=True, alloc_num=25))
        stray = apr_stream_beats(replace(last.desc, alloc_num=99), last.la)[:3]
        beats = first.apr_beats[:3] + whole.apr_beats + cut.apr_beats[:4] + stray + last.apr_beats
        view = await run_apr(env, [first, skipped, whole, cut, last], beats)

        # 1 + 1 for the close with a skip, 1 + 1 for the close with no match, and the two beats behind it
        assert view.amisorder == 6 and view.events == 6, f"view counts {view}"
        assert erased_res(env, first) == list(range(3 * 16 // first.desc.re_bytes, first.desc.num_re))
        assert len(erased_res(env, skipped)) == skipped.desc.num_re
        assert erased_res(env, cut) == list(range(4 * 16 // cut.desc.re_bytes, cut.desc.num_re))
        assert not erased_res(env, whole) and not erased_res(env, last)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


# STREAMS OUT OF STEP
@cocotb.test()
async def test_apr_ahead_window_hard_between(dut):
    """Soft, hard and soft allocations of 24, 24 and 60 REs with no received vector. The hard REs count in the
    sequence numbers, so the a priori stream takes the first allocation whole and the last one only up to its
    last beat whose REs lie below RE 16 of it, then stalls until the received vectors come."""
    async def body():
        env = await soft_env(dut)
        first = env.make(soft(nprb=2, layers=2, qm=4, avg=16, cap=64, alloc_num=61))
        hard = env.make(Desc(nprb=2, layers=2, qm=4, avg=16, cap=64, alloc_num=62))
        last = env.make(soft(nprb=5, layers=3, qm=2, avg=16, cap=64, post=True, apr_frac=1, alloc_num=63))
        await apr_runs_ahead(env, [first, hard, last])
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_behind_limit_hard_behind(dut):
    """A soft allocation of 12 REs whose a priori bytes are held, with a hard allocation of 48 REs behind it. The
    hard REs cannot be released ahead of the soft ones, so they count in the 32 between ingest and dispatch, and
    the input stream stops after exactly 32 received vectors with nothing leaving. It recovers once the a priori
    bytes come."""
    async def body():
        env = await soft_env(dut)
        held = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, apr_frac=2, alloc_num=71))
        hard = env.make(Desc(nprb=4, layers=2, qm=4, avg=16, cap=64, alloc_num=72))
        await env.submit(held)
        await env.submit(hard)
        release = Event()

        async def decoder():
            await release.wait()
            await env.send_apr(held)

        inputs = env.spawn(send_inputs(env, [held, hard]))
        apr_task = env.spawn(decoder())
        await quiet(env, lambda: env.driver.accepted)
        taken = len(held.rx_cycle) + len(hard.rx_cycle)
        assert len(held.rx_cycle) == held.desc.num_re and taken == 32, \
            f"{len(held.rx_cycle)} soft and {len(hard.rx_cycle)} hard received vectors taken, 12 and 20 expected"
        assert not inputs.done() and not env.llr.beats, "the hard REs were released ahead of the soft ones"

        release.set()
        await inputs
        await apr_task
        await env.drain()
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_error_bits_irq(dut):
    """ASHORT with beats dropped behind it, and ANOTLAST, with ERR_EN at 0, so irq must stay low throughout. Each
    of AMISORDER, ASHORT and ANOTLAST then raises irq alone when enabled and drops it when cleared by a write of
    one to its own ERR bit, which leaves the other bits set."""
    async def body():
        env = await soft_env(dut)
        await env.apb.write(REG_ERR_EN, 0)
        high = []
        env.spawn(watch_irq(dut, high))
        short = env.make(soft(nprb=2, layers=2, qm=6, avg=24, cap=96, apr_frac=2, alloc_num=81))
        open_ended = env.make(soft(nprb=1, layers=3, qm=6, avg=24, cap=96, alloc_num=82))
        last = env.make(soft(nprb=1, layers=2, qm=2, avg=8, cap=32, post=True, alloc_num=83))
        beats = list(short.apr_beats[:5]) + list(short.apr_beats[6:8])
        beats[4] = replace(beats[4], last=1)
        ending = list(open_ended.apr_beats)
        ending[-1] = replace(ending[-1], last=0)
        view = await run_apr(env, [short, open_ended, last], beats + ending + last.apr_beats)
        assert (view.amisorder, view.ashort, view.anotlast) == (2, 1, 1), f"view counts {view}"
        assert not high, f"irq high at cycles {high[:4]} with ERR_EN at 0"
        bits = ERR_AMISORDER | ERR_ASHORT | ERR_ANOTLAST
        await env.check_counters(err_events=view.events, err_bits=bits)

        for bit in (ERR_AMISORDER, ERR_ASHORT, ERR_ANOTLAST):
            await env.apb.write(REG_ERR_EN, ERR_ALL & ~bits)
            assert not await sample_irq(dut), f"irq high with ERR 0x{bits:03x} and ERR_EN 0x{ERR_ALL & ~bits:03x}"
            await env.apb.write(REG_ERR_EN, bit)
            assert await sample_irq(dut), f"irq low with ERR 0x{bits:03x} and ERR_EN 0x{bit:03x}"
            await env.apb.write(REG_ERR, bit)
            bits &= ~bit
            seen = await env.apb.read(REG_ERR)
            assert seen == bits, f"ERR reads 0x{seen:03x} after clearing 0x{bit:03x}, expected 0x{bits:03x}"
            assert not await sample_irq(dut), f"irq high after ERR 0x{bit:03x} was cleared"
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_and_input_errors_one_cycle(dut):
    """With a soft descriptor pending and nothing open, a stray received vector and a stray a priori beat are
    transferred in one cycle. ERR_COUNT must add both events and ERR must hold MISORDER and AMISORDER, and the
    allocation must then run whole."""
    async def body():
        env = await soft_env(dut)
        alloc = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, apr_frac=1, alloc_num=85))
        await env.submit(alloc)
        await ClockCycles(dut.clk, 10)

        await FallingEdge(dut.clk)
        collector = Alloc(desc=alloc.desc, res=[])
        stray_input = env.spawn(env.driver.send([Beat(0x1234, KIND_RX, 0)], collector))
        stray_apr = env.spawn(env.apr.send([AprBeat(0x5678, 3, 0)]))
        await stray_input
        await stray_apr
        input_cycle = collector.beat_cycles[0]
        apr_cycle = env.sb.apr_log[-1][1]
        assert apr_cycle == input_cycle, f"stray beats taken at cycles {input_cycle} and {apr_cycle}"
        await ClockCycles(dut.clk, 4)
        assert await env.apb.read(REG_ERR_COUNT) == 2
        assert await env.apb.read(REG_ERR) == ERR_MISORDER | ERR_AMISORDER

        apr_task = env.spawn(env.send_apr(alloc))
        await env.send(alloc)
        await apr_task
        await env.drain()
        env.finish()
        view = env.sb.apr_view()
        assert view.amisorder == 1 and view.events == 1, f"view counts {view}"
        assert not erased_res(env, alloc)
        await check_registers(env, view, input_events=1, input_bits=ERR_MISORDER)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_flag_meets_push(dut):
    """The flagged a priori beat of a soft allocation is taken in the cycle of its own push, while an earlier soft
    allocation is pending. The beat is compared with the descriptors pending before the push, so it matches none
    and is dropped as one AMISORDER event, the earlier allocation is not skipped, and both then run whole."""
    async def body():
        env = await soft_env(dut)
        earlier = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, apr_frac=1, alloc_num=86))
        pushed = env.make(soft(nprb=1, layers=3, qm=2, avg=16, cap=64, post=True, alloc_num=87))
        await env.submit(earlier)
        await ClockCycles(dut.clk, 10)
        push_edge, beat_edge = await push_meeting_beat(env, pushed.desc, pushed.apr_beats[0])
        env.sb.expect(pushed)
        assert beat_edge == push_edge, f"push completed at cycle {push_edge}, flagged beat taken at {beat_edge}"
        met = len(env.sb.apr_log) - 1

        # The replay has every descriptor pending from the start, so it sees the beat as one that matches none
        scoreboard = env.sb

        def replay():
            beats = [beat for beat, _ in scoreboard.apr_log]
            beats[met] = replace(beats[met], user=APR_FLAG | 0xFF)
            return apr_view([alloc.desc for alloc in scoreboard.expected[scoreboard.epoch_start:]], beats)

        scoreboard.apr_view = replay
        inputs = env.spawn(send_inputs(env, [earlier, pushed]))
        await env.apr.send(earlier.apr_beats + pushed.apr_beats)
        await inputs
        await env.drain()
        env.finish()
        view = env.sb.apr_view()
        assert view.amisorder == 1 and view.events == 1, f"view counts {view}"
        assert not erased_res(env, earlier) and not erased_res(env, pushed)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_most_negative_byte(dut):
    """A priori bytes of -128 on half of the bits sent as one, extrinsic and a posteriori, at F = 2 and FA = 3.
    Each allocation must match the model, which reads -128 as -127, and must hold an RE whose result would change
    if -128 were read as it stands."""
    async def body():
        env = await soft_env(dut)
        allocs = []
        for post in (False, True):
            alloc = env.make(soft(nprb=2, layers=2, qm=4, avg=64, cap=256, radius=4, frac=2, apr_frac=3, post=post,
                                  alloc_num=91 + post), snr_db=8)
            for values, re_rec in zip(alloc.la, alloc.res):
                for bit, sent in enumerate(re_rec.bits):
                    if sent and bit % 2:
                        values[bit] = -128
            alloc.apr_beats = apr_stream_beats(alloc.desc, alloc.la)
            allocs.append(alloc)
        await env.run(allocs)
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
        for alloc in allocs:
            changed = misread_changes(env, alloc)
            env.log.info(f"POST {int(alloc.desc.post)}: {changed} REs would change if -128 were read as it stands")
            assert changed, f"POST {int(alloc.desc.post)}: no RE tells -128 from -127"
    await bounded(dut, body(), 100_000)


# ERASED SOFT RE
@cocotb.test()
async def test_erased_inside_ashort(dut):
    """tlast on the received vector of RE 15 erases REs 16 to 23, and tlast on the sixth a priori beat leaves REs
    12 to 23 without all their bytes. REs 12 to 15 run with zero a priori and carry ZAPR, while REs 16 to 23 stay
    erased without ZAPR and do not count in ZAPR_COUNT."""
    async def body():
        env = await soft_env(dut)
        alloc = env.make(soft(nprb=2, layers=2, qm=4, avg=16, cap=64, apr_frac=1, alloc_num=31))
        after = env.make(soft(nprb=1, layers=3, qm=2, avg=16, cap=64, post=True, alloc_num=32))

        input_beats = list(alloc.beats)
        position = next(p for p, beat in enumerate(input_beats) if beat.re == 15)
        input_beats[position] = replace(input_beats[position], last=1)
        del input_beats[position + 1:]
        apr_beats = list(alloc.apr_beats[:6])
        apr_beats[-1] = replace(apr_beats[-1], last=1)

        view = await run_apr(env, [alloc, after], apr_beats + after.apr_beats, input_beats + after.beats)
        assert view.ashort == 1 and view.events == 1, f"view counts {view}"
        assert alloc.apr_state[12:] == ["zapr"] * 12, "the a priori cut does not reach the erased REs"
        erased = erased_res(env, alloc)
        zapr = [record.index for record in records_of(env, alloc) if record.stat["zapr"]]
        assert erased == list(range(16, 24)), f"erased REs {erased}"
        assert zapr == list(range(12, 16)), f"ZAPR on REs {zapr}"
        assert not erased_res(env, after)
        await check_registers(env, view, input_events=1, input_bits=ERR_SHORT)
        assert await env.apb.read(REG_ZAPR_COUNT) == 4
    await bounded(dut, body(), 100_000)


# RESET
@cocotb.test()
async def test_reset_apr_first_cycle(dut):
    """Reset in the middle of a soft allocation on both streams. From the first cycle after rst_n rises a flagged
    a priori beat with the old allocation number is presented, and the descriptor writes and the push of a new
    soft allocation with that number run back to back. s_axis_apr_tready must stay low at every cycle until
    CTRL.ENABLE is written, although the descriptor is pending, the beat must be taken in the cycle after the
    write, and the new allocation must then run whole."""
    async def body():
        env = await soft_env(dut)
        old = env.make(soft(nprb=8, nsym=2, layers=4, qm=4, avg=32, cap=128, alloc_num=41), snr_db=15)
        await env.submit(old)
        inputs = env.spawn(env.driver.send(old.beats, old))
        apr_task = env.spawn(env.send_apr(old))
        waited = 0
        while len(old.apr_beat_cycles) < 10:
            await RisingEdge(dut.clk)
            await Timer(1, "ps")
            waited += 1
            assert waited < 20_000, f"only {len(old.apr_beat_cycles)} a priori beats taken in {waited} cycles"

        # Reset with the beat and the push set up for the first cycle after release
        env.driver.abort = env.driver.busy
        env.apr.abort = env.apr.busy
        dut.s_axis_tvalid.value = 0
        dut.s_axis_apr_tvalid.value = 0
        await env.assert_reset(6)
        new = env.make(soft(nprb=1, layers=3, qm=4, avg=24, cap=96, post=True, apr_frac=2, alloc_num=41),
                       snr_db=20)
        high = []
        watch = env.spawn(watch_apr_ready(dut, high))
        accepted = env.apr.accepted
        new_apr_task = env.spawn(env.apr.send(new.apr_beats, new))
        words = new.desc.words()
        pushed = await env.apb.burst([(REG_DESC0, True, words[0]), (REG_DESC1, True, words[1]),
                                      (REG_DESC2, True, words[2]), (REG_DESC3, True, words[3]),
                                      (REG_PUSH, True, 1)], first_edge=False)
        assert [result[1] for result in pushed] == [0] * 5, f"pslverr on the descriptor writes {pushed}"
        assert pushed[0][2] == RELEASE_WAITS, \
            f"the first write after reset took {pushed[0][2]} wait states, expected {RELEASE_WAITS}"
        env.sb.expect(new)
        assert not await inputs and not await apr_task, "the old allocation finished before reset"

        await ClockCycles(dut.clk, 40)
        assert not high, f"s_axis_apr_tready high at cycles {high[:4]} with CTRL.ENABLE 0"
        assert env.apr.accepted == accepted, "an a priori beat was taken before CTRL.ENABLE was written"
        await env.apb.write(REG_ERR_EN, ERR_ALL)
        await env.apb.write(REG_CTRL, 1)
        enabled = env.apb.last_edge
        await env.send(new)
        await new_apr_task
        await env.drain()
        watch.cancel()
        env.finish()
        env.log.info(f"CTRL.ENABLE written at cycle {enabled}, s_axis_apr_tready first high at "
                     f"{min(high, default=None)}, first a priori beat taken at {new.apr_beat_cycles[0]}")
        assert high and min(high) >= enabled, \
            f"s_axis_apr_tready first high at cycle {min(high, default=None)}, CTRL.ENABLE written at {enabled}"
        assert new.apr_beat_cycles[0] == enabled + 1, \
            f"first a priori beat taken at cycle {new.apr_beat_cycles[0]}, CTRL.ENABLE written at {enabled}"
        view = env.sb.apr_view()
        assert view.events == 0 and not erased_res(env, new), f"view counts {view}"
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


# SIGN RULES
@cocotb.test()
async def test_sign_rule_extrinsic(dut):
    """Extrinsic allocations at 6 dB with a priori LLRs at mutual information 0.9, with F above, equal to and below
    FA. Wherever an extrinsic LLR is below the clip level it is L_D - LA_F exactly, so L_D is rebuilt from it and
    every nonzero L_D must carry the sign of its HARD bit. Some extrinsic LLRs must differ in sign from HARD, or
    the rule is not exercised."""
    async def body():
        env = await soft_env(dut)
        settings = ((3, 3), (3, 1), (1, 3))
        allocs = [env.make(soft(nprb=2, layers=4, qm=4, avg=64, cap=256, radius=4, order=2, frac=frac,
                                apr_frac=frac_a, alloc_num=51 + number), snr_db=6, mi=0.9)
                  for number, (frac, frac_a) in enumerate(settings)]
        await env.run(allocs)
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)

        for alloc in allocs:
            desc = alloc.desc
            checked = differ = 0
            wrong = []
            for record in records_of(env, alloc):
                if record.stat["eras"]:
                    continue
                for bit, value in enumerate(record.llr):
                    hard = (record.stat["hard"] >> bit) & 1
                    if abs(value) >= desc.clip:
                        continue
                    posterior = value + aligned_apriori(alloc.apr_taken[record.index][bit], desc.frac,
                                                        desc.apr_frac)
                    if posterior:
                        checked += 1
                        differ += value != 0 and (value < 0) != bool(hard)
                        if (posterior < 0) != bool(hard):
                            wrong.append((record.index, bit, value, posterior, hard))
            env.log.info(f"F {desc.frac}, FA {desc.apr_frac}: L_D rebuilt on {checked} bits, {differ} of them with "
                         f"an extrinsic sign other than HARD")
            assert not wrong, f"F {desc.frac}, FA {desc.apr_frac}: (RE, bit, L_E, L_D, HARD) {wrong[:4]}"
            assert checked and differ, f"F {desc.frac}, FA {desc.apr_frac}: the case does not exercise the rule"
    await bounded(dut, body(), 100_000)
