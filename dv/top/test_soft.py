from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer

from hsd_env import (ERR_AMISORDER, ERR_ANOTLAST, ERR_ASHORT, ERR_BADDESC, ERR_MISORDER, ERR_SHORT, ID_VALUE,
                     REG_CTRL, REG_CUT_COUNT, REG_DESC1, REG_ERR, REG_ERR_COUNT, REG_ERR_EN, REG_STATUS,
                     REG_ZAPR_COUNT, ROB_SLOTS, Alloc, Desc, Env, apply_view, apr_stream_beats, bounded, now,
                     set_arrivals)

RELEASE_WAITS = 2  # the block leaves reset at the third rising edge after rst_n rises
ERR_ALL = (1 << 10) - 1


# HELPERS
async def soft_env(dut):
    env = Env(dut)
    await env.start()
    env.need_apr()
    await env.apb.write(REG_ERR_EN, ERR_ALL)
    return env


def soft(**fields):
    return Desc(soft=True, **fields)


def set_la(alloc, index, bit, value):
    """Changes one a priori byte and rebuilds the allocation's a priori beats."""
    alloc.la[index][bit] = value
    alloc.apr_beats = apr_stream_beats(alloc.desc, alloc.la)


def apr_error_bits(view):
    return ((ERR_AMISORDER if view.amisorder else 0) | (ERR_ASHORT if view.ashort else 0)
            | (ERR_ANOTLAST if view.anotlast else 0))


async def quiet(env, count, cycles=1000):
    """Waits until count() has not moved for the given number of cycles, and returns its value."""
    seen, still = count(), 0
    while still < cycles:
        await ClockCycles(env.dut.clk, 50)
        still = still + 50 if count() == seen else 0
        seen = count()
    return seen


async def send_inputs(env, allocs):
    for alloc in allocs:
        await env.send(alloc)


async def send_beats(env, allocs, beats):
    """Sends an input beat sequence as one and times each RE from the beat that the ingest view says ingest took
    for it. Returns the view."""
    view = apply_view(allocs, beats)
    collector = Alloc(desc=allocs[0].desc, res=[])
    await env.driver.send(beats, collector)
    set_arrivals(allocs, view, collector.beat_cycles)
    return view


async def run_apr(env, allocs, apr_beats, input_beats=None):
    """Pushes the allocations, sends their input beats (or the given sequence) and the given a priori beats at the
    same time, drains and checks. Returns the a priori view, whose events must match the registers."""
    for alloc in allocs:
        await env.submit(alloc)
    if input_beats is None:
        inputs = env.spawn(send_inputs(env, allocs))
    else:
        inputs = env.spawn(send_beats(env, allocs, input_beats))
    await env.apr.send(apr_beats)
    await inputs
    await env.drain()
    env.finish()
    return env.sb.apr_view()


async def check_registers(env, view, input_events=0, input_bits=0):
    await env.check_counters(err_events=view.events + input_events, err_bits=apr_error_bits(view) | input_bits)
    if view.events:
        assert int(env.dut.irq.value), "irq low with an a priori stream error enabled"


def erased_res(env, alloc):
    return [record.index for record in env.sb.records if record.alloc is alloc and record.stat["eras"]]


# MODES
@cocotb.test()
async def test_soft_modes(dut):
    """Soft and hard allocations interleaved at every rank and modulation, every radius code, order and output
    mode, every FA, with gaps on both input streams and random sink readiness."""
    async def body():
        env = await soft_env(dut)
        env.driver.p_gap = 0.2
        env.apr.p_gap = 0.3
        env.llr.set_ready(0.7)
        env.stat.set_ready(0.8)
        allocs = []
        step = 0
        for layers in (1, 2, 3, 4):
            for qm in (2, 4, 6, 8):
                unlimited = step % 5 == 4 and layers * qm <= 12
                common = dict(nprb=1, layers=layers, qm=qm, group=(4, 6, 12)[step % 3], order=step % 3,
                              avg=max(layers, 24), cap=96, unlimited=unlimited)
                soft_desc = soft(radius=step % 8, post=bool(step // 8 % 2), apr_frac=step % 4,
                                 frac=(step + 1) % 4, clip=127 if step % 4 else 40, alloc_num=2 * step, **common)
                hard_desc = Desc(radius=(step + 3) % 8, frac=step % 4, alloc_num=2 * step + 1, **common)
                allocs.append(env.make(soft_desc, snr_db=12 + step % 3 * 6))
                allocs.append(env.make(hard_desc, snr_db=15))
                step += 1

        # The most negative byte reads as -127
        set_la(allocs[6], 0, 0, -128)
        set_la(allocs[20], 3, 1, -128)

        await env.run(allocs)
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
        assert await env.apb.read(REG_ZAPR_COUNT) == 0
    await bounded(dut, body(), 400_000)


# A PRIORI STREAM ERRORS
@cocotb.test()
async def test_apr_skip(dut):
    """A flagged a priori beat that matches a later soft descriptor skips the two ahead of it, whose REs leave
    erased. The hard descriptor between them is not pending on the a priori stream."""
    async def body():
        env = await soft_env(dut)
        first = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=1))
        hard = env.make(Desc(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=2))
        second = env.make(soft(nprb=1, layers=3, qm=2, avg=16, cap=64, post=True, alloc_num=3))
        third = env.make(soft(nprb=1, layers=4, qm=4, avg=32, cap=128, apr_frac=2, alloc_num=4))
        allocs = [first, hard, second, third]
        view = await run_apr(env, allocs, third.apr_beats)
        assert view.amisorder == 2 and view.events == 2, f"view counts {view}"
        for alloc in (first, second):
            assert len(erased_res(env, alloc)) == alloc.desc.num_re, f"allocation {alloc.tag} not erased"
        assert not erased_res(env, hard) and not erased_res(env, third)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_close_by_flag(dut):
    """A flagged beat inside an open a priori allocation closes it. The REs whose bytes were all in run, the others
    leave erased, and the flagged beat starts the next allocation."""
    async def body():
        env = await soft_env(dut)
        first = env.make(soft(nprb=2, layers=3, qm=4, avg=32, cap=128, apr_frac=1, alloc_num=7))
        second = env.make(soft(nprb=1, layers=2, qm=6, avg=24, cap=96, post=True, alloc_num=8))
        cut = 5  # beats of the first allocation sent, the last one splits an RE
        view = await run_apr(env, [first, second], first.apr_beats[:cut] + second.apr_beats)
        assert view.amisorder == 1 and view.events == 1, f"view counts {view}"
        complete = cut * 16 // first.desc.re_bytes
        assert erased_res(env, first) == list(range(complete, first.desc.num_re))
        assert not erased_res(env, second)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_flag_matches_nothing(dut):
    """Flagged a priori beats whose numbers match no pending soft descriptor, one of them a hard descriptor's, are
    dropped with the beats behind them, each beat one AMISORDER event."""
    async def body():
        env = await soft_env(dut)
        hard = env.make(Desc(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=11))
        wanted = env.make(soft(nprb=1, layers=4, qm=2, avg=24, cap=64, apr_frac=3, alloc_num=12))
        stray = apr_stream_beats(replace(wanted.desc, alloc_num=13), wanted.la)
        as_hard = apr_stream_beats(replace(wanted.desc, alloc_num=11), wanted.la)
        view = await run_apr(env, [hard, wanted], stray[:3] + as_hard[:2] + wanted.apr_beats)
        assert view.amisorder == 5 and view.events == 5, f"view counts {view}"
        assert not erased_res(env, wanted)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_early_tlast(dut):
    """tlast before the a priori allocation's last beat sets ASHORT. The REs without all their bytes run with zero a
    priori and carry ZAPR, the beats after it are dropped as one AMISORDER event each, and the next allocation
    starts."""
    async def body():
        env = await soft_env(dut)
        first = env.make(soft(nprb=2, layers=2, qm=6, avg=24, cap=96, apr_frac=2, alloc_num=21))
        second = env.make(soft(nprb=1, layers=1, qm=8, avg=8, cap=32, post=True, alloc_num=22))
        cut = 4
        beats = list(first.apr_beats)
        beats[cut] = replace(beats[cut], last=1)
        view = await run_apr(env, [first, second], beats[:cut + 1] + beats[cut + 1:cut + 4] + second.apr_beats)
        assert view.ashort == 1 and view.amisorder == 3, f"view counts {view}"
        complete = (cut + 1) * 16 // first.desc.re_bytes
        zapr = [record.index for record in env.sb.records if record.alloc is first and record.stat["zapr"]]
        assert zapr == list(range(complete, first.desc.num_re)), f"ZAPR on REs {zapr}"
        await check_registers(env, view)
        assert await env.apb.read(REG_ZAPR_COUNT) == len(zapr)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_lost_and_repeated_beat(dut):
    """A lost a priori beat and a repeated one each give a wrong beat index. The allocation ends on the a priori
    stream with one AMISORDER event, its REs without all their bytes carry ZAPR, and every beat after it up to the
    next flagged beat is dropped as one event, so no byte lands on the wrong bit."""
    async def body():
        env = await soft_env(dut)
        lost = env.make(soft(nprb=2, layers=2, qm=4, avg=16, cap=64, apr_frac=1, alloc_num=35))
        repeated = env.make(soft(nprb=1, layers=3, qm=6, avg=24, cap=96, post=True, alloc_num=36))
        last = env.make(soft(nprb=1, layers=1, qm=2, avg=4, cap=16, alloc_num=37))
        beats = (lost.apr_beats[:3] + lost.apr_beats[4:] + repeated.apr_beats[:3] + repeated.apr_beats[2:]
                 + last.apr_beats)
        view = await run_apr(env, [lost, repeated, last], beats)
        events = len(lost.apr_beats) - 4 + len(repeated.apr_beats) - 2
        assert view.amisorder == events and view.events == events, f"view counts {view}, {events} expected"
        for alloc in (lost, repeated):
            complete = 3 * 16 // alloc.desc.re_bytes
            zapr = [record.index for record in env.sb.records if record.alloc is alloc and record.stat["zapr"]]
            assert zapr == list(range(complete, alloc.desc.num_re)), f"allocation {alloc.tag}: ZAPR on REs {zapr}"
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_index_wrap(dut):
    """An a priori allocation of 300 beats, whose beat index wraps at 256, runs without an event."""
    async def body():
        env = await soft_env(dut)
        alloc = env.make(soft(nprb=25, layers=4, qm=4, avg=16, cap=64, apr_frac=2, alloc_num=38), snr_db=25)
        assert len(alloc.apr_beats) == 300 and alloc.apr_beats[257].user == 1
        await env.run([alloc])
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_missing_tlast(dut):
    """The last a priori beat of an allocation without tlast sets ANOTLAST and closes it by its count, so the next
    flagged beat starts the next allocation without a further event."""
    async def body():
        env = await soft_env(dut)
        first = env.make(soft(nprb=1, layers=3, qm=6, avg=24, cap=96, alloc_num=31))
        second = env.make(soft(nprb=1, layers=2, qm=2, avg=8, cap=32, post=True, apr_frac=1, alloc_num=32))
        beats = list(first.apr_beats)
        beats[-1] = replace(beats[-1], last=0)
        view = await run_apr(env, [first, second], beats + second.apr_beats)
        assert view.anotlast == 1 and view.events == 1, f"view counts {view}"
        assert not erased_res(env, first) and not erased_res(env, second)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


# STREAMS OUT OF STEP
async def apr_runs_ahead(env, allocs):
    """Pushes the allocations and sends the a priori bytes of the soft ones with no received vector. Every soft
    allocation but the last must be taken whole, and the last only up to its last beat whose REs lie below the
    oldest unreleased RE plus 64. The received vectors then follow."""
    for alloc in allocs:
        await env.submit(alloc)
    softs = [alloc for alloc in allocs if alloc.desc.soft]
    ahead, last = softs[:-1], softs[-1]
    window = 64 - sum(alloc.desc.num_re for alloc in allocs[:-1])
    expected = next(position for position, beat in enumerate(last.apr_beats) if max(beat.carries) >= window)

    async def decoder():
        for alloc in softs:
            await env.send_apr(alloc)

    apr_task = env.spawn(decoder())
    taken = await quiet(env, lambda: env.apr.accepted)
    for alloc in ahead:
        assert len(alloc.apr_beat_cycles) == len(alloc.apr_beats), \
            f"{len(alloc.apr_beat_cycles)} of {len(alloc.apr_beats)} beats of allocation {alloc.desc.alloc_num} taken"
    assert len(last.apr_beat_cycles) == expected, \
        f"{len(last.apr_beat_cycles)} beats of the last allocation taken ahead, the window allows {expected}"
    assert not apr_task.done() and taken == sum(len(alloc.apr_beats) for alloc in ahead) + expected
    env.log.info(f"a priori stream stalled {expected} beats into the last allocation")

    await send_inputs(env, allocs)
    await apr_task
    await env.drain()
    env.finish()
    await env.check_counters(err_events=0, err_bits=0)


@cocotb.test()
async def test_apr_ahead_window(dut):
    """The a priori stream runs ahead alone. A 60-RE allocation is taken whole, and the next one only up to the
    last beat whose REs lie below the oldest unreleased RE plus 64. A source that holds its received vectors until
    the a priori stream has finished therefore stalls, and it recovers once it sends them."""
    async def body():
        env = await soft_env(dut)
        first = env.make(soft(nprb=5, layers=2, qm=4, avg=16, cap=64, alloc_num=41))
        second = env.make(soft(nprb=8, layers=3, qm=2, avg=16, cap=64, post=True, alloc_num=42))
        await apr_runs_ahead(env, [first, second])
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_apr_behind_limit(dut):
    """The input stream runs ahead alone and stops after 32 received vectors, because REs that wait for a priori
    bytes count in the 32 between ingest and dispatch. A source that holds the a priori bytes until the input has
    finished therefore stalls, and it recovers once it sends them."""
    async def body():
        env = await soft_env(dut)
        alloc = env.make(soft(nprb=8, layers=2, qm=4, avg=16, cap=64, apr_frac=2, alloc_num=51))
        await env.submit(alloc)
        release = Event()

        async def decoder():
            await release.wait()
            await env.send_apr(alloc)

        inputs = env.spawn(env.send(alloc))
        apr_task = env.spawn(decoder())
        await quiet(env, lambda: env.driver.accepted)
        assert len(alloc.rx_cycle) == 32, f"{len(alloc.rx_cycle)} received vectors taken ahead, 32 expected"
        assert not inputs.done() and not env.llr.beats

        release.set()
        await inputs
        await apr_task
        await env.drain()
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_decoder_stall(dut):
    """A decoder stall of 1,000 cycles inside a soft allocation with 36 REs of a cap-64 hard allocation queued
    behind it. Ingest's time base stops while its oldest RE waits for a priori bytes alone, so no RE is cut, and
    every latency counts from the later beats."""
    async def body():
        env = await soft_env(dut)
        soft_alloc = env.make(soft(nprb=2, layers=4, qm=6, avg=64, cap=128, apr_frac=3, alloc_num=61), snr_db=14)
        hard = env.make(Desc(nprb=3, layers=4, qm=6, avg=64, cap=64, radius=4, order=2, alloc_num=62), snr_db=14)
        await env.submit(soft_alloc)
        await env.submit(hard)
        stall_after = len(soft_alloc.apr_beats) // 3
        inputs = env.spawn(send_inputs(env, [soft_alloc, hard]))
        await env.send_apr(soft_alloc, pause_after={stall_after: 1000})
        await inputs
        await env.drain()
        env.finish()
        resume = soft_alloc.apr_beat_cycles[stall_after + 1]
        gap = resume - soft_alloc.apr_beat_cycles[stall_after]
        assert gap >= 1000, f"the a priori stream paused only {gap} cycles"
        behind = sum(cycle < resume for cycle in hard.rx_cycle.values())
        env.log.info(f"{behind} hard received vectors taken before the a priori stream resumed")
        assert behind, "no hard RE waited behind the stalled soft allocation"
        cuts = [(record.alloc.tag, record.index) for record in env.sb.records if record.stat["cut"]]
        assert not cuts, f"REs cut across the decoder stall: {cuts}"
        assert env.sb.latency_checked == soft_alloc.desc.num_re + hard.desc.num_re, \
            f"latency checked on {env.sb.latency_checked} REs"
        assert await env.apb.read(REG_CUT_COUNT) == 0
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_extrinsic_clip(dut):
    """Extrinsic LLRs are formed from the unclipped L_D. With a priori bytes of 127 and 80 (FA = F = 3) agreeing with
    the sent bits, at CLIP 127 and 64, extrinsic LLRs below the clip level keep the sign of L_A although
    |L_A| + |L_E| passes the clip, which a clipped L_D cannot give."""
    async def body():
        env = await soft_env(dut)
        allocs = []
        for number, (strength, clip) in enumerate(((127, 127), (80, 64))):
            desc = soft(nprb=1, layers=2, qm=4, avg=32, cap=128, frac=3, apr_frac=3, clip=clip, radius=4,
                        alloc_num=131 + number)
            alloc = env.make(desc, snr_db=10)
            alloc.la = [[-strength if bit else strength for bit in re_rec.bits] for re_rec in alloc.res]
            alloc.apr_beats = apr_stream_beats(desc, alloc.la)
            allocs.append(alloc)
        await env.run(allocs)
        env.finish()
        for alloc in allocs:
            past = 0
            for record in env.sb.records:
                if record.alloc is not alloc:
                    continue
                for value, prior in zip(record.llr, alloc.la[record.index]):
                    below = 0 < abs(value) < alloc.desc.clip
                    past += below and value * prior > 0 and abs(value) + abs(prior) > alloc.desc.clip
            env.log.info(f"CLIP {alloc.desc.clip}: {past} extrinsic LLRs agree with L_A past the clip")
            assert past, f"CLIP {alloc.desc.clip}: no extrinsic LLR agrees with L_A past the clip"
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_skip_on_input_stream(dut):
    """Of three equal soft allocations the first is skipped on the input stream. It still takes its own a priori
    bytes and its REs leave erased, and the other two run with their own bytes."""
    async def body():
        env = await soft_env(dut)
        allocs = [env.make(soft(nprb=1, layers=3, qm=4, avg=24, cap=96, apr_frac=2, alloc_num=71 + index))
                  for index in range(3)]
        skipped, kept = allocs[0], allocs[1:]
        view = await run_apr(env, allocs, [beat for alloc in allocs for beat in alloc.apr_beats],
                             input_beats=kept[0].beats + kept[1].beats)
        assert view.events == 0
        assert len(erased_res(env, skipped)) == skipped.desc.num_re
        assert not erased_res(env, kept[0]) and not erased_res(env, kept[1])
        await check_registers(env, view, input_events=1, input_bits=ERR_MISORDER)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_skip_on_apr_stream(dut):
    """A soft allocation skipped on the a priori stream still takes its received vectors, and its REs leave
    erased."""
    async def body():
        env = await soft_env(dut)
        skipped = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=81))
        kept = env.make(soft(nprb=1, layers=3, qm=4, avg=24, cap=96, alloc_num=82))
        view = await run_apr(env, [skipped, kept], kept.apr_beats)
        assert view.amisorder == 1 and view.events == 1
        assert len(erased_res(env, skipped)) == skipped.desc.num_re and not erased_res(env, kept)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_erased_soft_re(dut):
    """Soft REs erased on the input stream by an early tlast leave all-zero LLRs in both output modes, and still
    wait for their a priori bytes, which come late. 528 soft REs with strong a priori LLRs go first, so every
    reorder slot of an erased RE held nonzero a priori bytes before."""
    async def body():
        env = await soft_env(dut)
        filler = env.make(soft(nprb=44, layers=1, qm=2, avg=4, cap=16, apr_frac=3, alloc_num=90), mi=0.9)
        await env.submit(filler)
        apr_task = env.spawn(env.send_apr(filler))
        await env.send(filler)
        await apr_task

        allocs = [env.make(soft(nprb=1, nsym=2, layers=2, qm=6, avg=24, cap=96, post=post, apr_frac=2,
                                alloc_num=91 + post)) for post in (False, True)]
        input_beats = []
        for alloc in allocs:
            beats = list(alloc.beats)
            position = next(p for p, beat in enumerate(beats) if beat.re == 5)
            end = next(p for p, beat in enumerate(beats) if beat.re == alloc.desc.re_per_sym - 1)
            beats[position] = replace(beats[position], last=1)
            del beats[position + 1:end + 1]
            input_beats += beats
        for alloc in allocs:
            await env.submit(alloc)
        inputs = env.spawn(send_beats(env, allocs, input_beats))
        await ClockCycles(dut.clk, 600)
        for alloc in allocs:
            await env.send_apr(alloc)
        input_view = await inputs
        await env.drain()
        env.finish()
        sequence = filler.desc.num_re
        for alloc in allocs:
            erased = erased_res(env, alloc)
            assert erased == list(range(6, alloc.desc.re_per_sym)), f"erased REs {erased}"
            early = [index for index in erased if alloc.apr_settle[index] <= alloc.rx_cycle[5]]
            assert not early, f"the a priori bytes of erased REs {early} came in before the early tlast"
            blank = [index for index in erased if not any(filler.apr_taken[sequence + index - ROB_SLOTS])]
            assert not blank, f"the reorder slots of erased REs {blank} held zero a priori bytes before"
            sequence += alloc.desc.num_re
        await env.check_counters(err_events=input_view.short, err_bits=ERR_SHORT)
    await bounded(dut, body(), 100_000)


# RESET
@cocotb.test()
async def test_reset_apr_traffic(dut):
    """Reset while both streams carry a soft allocation. The a priori port is not ready in reset, an APB read and an
    a priori beat are presented in the first cycle after it, and the tail of the old allocation is dropped, one
    AMISORDER event a beat, before the new one runs."""
    async def body():
        env = await soft_env(dut)
        old = env.make(soft(nprb=8, nsym=2, layers=4, qm=4, avg=32, cap=128, alloc_num=101), snr_db=15)
        await env.submit(old)
        inputs = env.spawn(env.driver.send(old.beats, old))
        apr_task = env.spawn(env.send_apr(old))

        # The window and the 32-RE limit pace the a priori stream, so no fixed cycle is sure to fall inside it.
        # Wait for the transfer of its middle beat instead, and reset right behind it. The short wait after the
        # edge lets the driver log the beat of that edge first.
        middle = len(old.apr_beats) // 2
        waited = 0
        while len(old.apr_beat_cycles) < middle and not apr_task.done():
            await RisingEdge(dut.clk)
            await Timer(1, "ps")
            waited += 1
            assert waited < 20_000, f"only {len(old.apr_beat_cycles)} a priori beats taken in {waited} cycles"
        assert len(old.apr_beat_cycles) == middle and not apr_task.done(), \
            "the a priori stream was not under way at reset"
        assert old.apr_beat_cycles[-1] == now(), "no a priori beat was transferred in the cycle before reset"
        env.log.info(f"reset after a priori beat {middle} of {len(old.apr_beats)} at cycle {now()}, first beat at "
                     f"cycle {old.apr_beat_cycles[0]}")

        # Reset with the read and the beat set up for the first cycle after release
        env.driver.abort = env.driver.busy
        env.apr.abort = env.apr.busy
        dut.s_axis_tvalid.value = 0
        dut.s_axis_apr_tvalid.value = 0
        await env.assert_reset(6)
        new = env.make(soft(nprb=1, layers=3, qm=4, avg=24, cap=96, post=True, alloc_num=102), snr_db=20)
        stale = old.apr_beats[len(old.apr_beat_cycles) + 2:len(old.apr_beat_cycles) + 6]
        new_apr_task = env.spawn(env.apr.send(stale + new.apr_beats))
        data, error = await env.apb._access(REG_ZAPR_COUNT, False, first_edge=False)
        assert data == 0 and not error, f"first read after reset gave ZAPR_COUNT {data}, pslverr {error}"
        assert env.apb.last_waits == RELEASE_WAITS, \
            f"first read after reset took {env.apb.last_waits} wait states, expected {RELEASE_WAITS}"
        assert not await inputs, "the input stream finished before reset"
        assert not await apr_task, "the a priori stream of the old allocation finished before reset"
        assert await env.apb.read(0) == ID_VALUE

        # Nothing is taken before a soft descriptor is pending and the block is enabled
        accepted = env.apr.accepted
        await ClockCycles(dut.clk, 20)
        assert env.apr.accepted == accepted, "an a priori beat was taken with nothing pending"
        await env.apb.write(REG_ERR_EN, ERR_ALL)
        await env.apb.write(REG_CTRL, 1)
        await env.submit(new)
        await env.send(new)
        await new_apr_task
        await env.drain()
        env.finish()
        view = env.sb.apr_view()
        assert view.amisorder == len(stale) and view.events == len(stale), f"view counts {view}"
        await env.check_counters(err_events=view.events, err_bits=ERR_AMISORDER)
    await bounded(dut, body(), 100_000)


# SIGN RULES AND REGISTERS
@cocotb.test()
async def test_sign_rules(dut):
    """A posteriori LLRs carry the sign of the status hard bits, and the hard bits are the model's a posteriori
    decision in both output modes. Strong a priori LLRs at low SNR make extrinsic signs differ from them."""
    async def body():
        env = await soft_env(dut)
        allocs = [env.make(soft(nprb=2, layers=4, qm=4, avg=64, cap=256, post=post, apr_frac=3, radius=4, order=2,
                                frac=3, alloc_num=111 + post), snr_db=6, mi=0.9) for post in (True, False)]
        allocs.append(env.make(Desc(nprb=1, layers=4, qm=4, avg=64, cap=256, alloc_num=113), snr_db=6))
        await env.run(allocs)
        env.finish()
        checked = {True: 0, False: 0}
        differ = {True: 0, False: 0}
        for record in env.sb.records:
            if not record.alloc.desc.soft:
                continue
            post = record.alloc.desc.post
            for bit, value in enumerate(record.llr):
                if value:
                    checked[post] += 1
                    differ[post] += (value < 0) != bool((record.stat["hard"] >> bit) & 1)
        env.log.info(f"LLR signs against status HARD: a posteriori {differ[True]} of {checked[True]} differ, "
                     f"extrinsic {differ[False]} of {checked[False]} differ")
        assert checked[True] and not differ[True], "an a posteriori LLR disagrees with the hard bits"
        assert differ[False], "no extrinsic LLR sign differs from the hard bits, so the mode is not exercised"
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_post_without_soft(dut):
    """POST without SOFT is refused with BADDESC, and the new fields of DESC1 read back."""
    async def body():
        env = await soft_env(dut)
        bad = Desc(nprb=1, layers=2, qm=4, avg=16, cap=64, post=True, alloc_num=121)
        await env.push(bad, expect_error=ERR_BADDESC)
        assert await env.apb.read(REG_ERR) == ERR_BADDESC
        assert await env.apb.read(REG_ERR_COUNT) == 1
        assert (await env.apb.read(REG_STATUS) >> 8) & 0x1F == 0, "the refused push took a queue entry"

        for fields in (dict(soft=True), dict(soft=True, post=True, apr_frac=3), dict(soft=True, apr_frac=1)):
            desc = replace(bad, **{"post": False, **fields})
            await env.apb.write(REG_DESC1, desc.words()[1] | 1 << 31)
            seen = await env.apb.read(REG_DESC1)
            assert seen == desc.words()[1], f"DESC1 reads 0x{seen:08x}, wrote 0x{desc.words()[1]:08x}"
        good = env.make(replace(bad, soft=True))
        await env.run([good])
        env.finish()
        await env.check_counters(err_events=1, err_bits=ERR_BADDESC)
    await bounded(dut, body(), 100_000)
