import random
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import hsd_model as model
from hsd_env import (APR_FLAG, ERR_AMISORDER, ERR_MISORDER, REG_ERR, REG_ERR_COUNT, Desc, apr_stream_beats, bounded,
                     now, sat16, twin_columns)
from hsd_measure import posterior_points
from test_soft import check_registers, erased_res, quiet, run_apr, send_inputs, soft, soft_env

APR_DELAY = 3000
WAITING = 31  # received vectors held for a priori bytes, one fewer than the admission limit
COST_WIDTH = 27  # bits of the largest symbol cost, 8 x (2^24 - 1) at 256-QAM


# HELPERS
def records_of(env, alloc):
    return [record for record in env.sb.records if record.alloc is alloc]


async def wait_for(env, condition, limit, what):
    start = now()
    while not condition():
        await ClockCycles(env.dut.clk, 8)
        assert now() - start < limit, f"{what} did not happen within {limit} cycles"


def hard_latencies(env, alloc):
    return [record.latency for record in records_of(env, alloc) if record.latency is not None]


# FLAGGED BEAT BEHIND THE WINDOW
async def lost_ahead_of_window(dut, close_after=None, input_skips=False):
    """A soft allocation S is lost on the a priori stream, wholly or after the beat that completes RE close_after,
    and the flagged beat of the soft allocation S2 behind it carries REs at least 64 past the oldest unreleased RE.
    The skip or close must take effect while the flagged beat waits for the window."""
    env = await soft_env(dut)
    nprb = 12 if close_after is None else 17
    lost = env.make(soft(nprb=nprb, layers=1, qm=2, avg=4, cap=16, apr_frac=1, alloc_num=1), snr_db=15)
    after = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, post=True, apr_frac=2, alloc_num=2), snr_db=15)
    apr_beats = list(after.apr_beats)
    kept = 0
    if close_after is not None:
        kept = next(position for position, beat in enumerate(lost.apr_beats) if max(beat.carries) >= close_after) + 1
        apr_beats = lost.apr_beats[:kept] + apr_beats
    oldest = max(lost.apr_beats[kept - 1].completes) + 1 if kept else 0
    assert lost.desc.num_re >= oldest + 64, "the flagged beat of S2 lies inside the window"

    input_beats = after.beats if input_skips else None
    view = await run_apr(env, [lost, after], apr_beats, input_beats)
    assert view.amisorder == 1 and view.events == 1, f"a priori view counts {view}"
    erased = erased_res(env, lost)
    assert erased == list(range(oldest, lost.desc.num_re)), \
        f"erased REs of S run from {erased[:1]} to {erased[-1:]}, expected {oldest} to {lost.desc.num_re - 1}"
    assert not erased_res(env, after), "REs of S2 left erased"
    await check_registers(env, view, input_events=int(input_skips), input_bits=ERR_MISORDER if input_skips else 0)
    return env


@cocotb.test()
async def test_apr_skip_behind_window(dut):
    """The decoder loses a soft allocation of 144 REs and sends the flagged beat of the next one, whose first RE is
    144 past the oldest unreleased RE. The skip must not wait for the window: one AMISORDER, every RE of the lost
    allocation erased, the next one correct, and no hang."""
    await bounded(dut, lost_ahead_of_window(dut), 60_000)


@cocotb.test()
async def test_apr_close_behind_window(dut):
    """A soft allocation of 204 REs loses its a priori beats after the one that completes RE 50, and the flagged
    beat of the next allocation carries RE 204. The close must not wait for the window: one AMISORDER, the REs
    without all their bytes erased, the next allocation correct, and no hang."""
    await bounded(dut, lost_ahead_of_window(dut, close_after=50), 60_000)


@cocotb.test()
async def test_apr_skip_on_both_streams(dut):
    """The lost soft allocation of 144 REs is skipped on the input stream as well, so its REs are erased there and
    still wait for their a priori bytes. The skip on the a priori stream must not wait for the window."""
    await bounded(dut, lost_ahead_of_window(dut, input_skips=True), 60_000)


# FINISH-BY TIME AND LATENCY
@cocotb.test()
async def test_released_res_keep_finish_by(dut):
    """96 hard REs with A = C = 128 at 10 dB, then a soft allocation whose a priori bytes come 3,000 cycles after its
    first received vector. The hard REs were released before the wait began, so they keep their finish-by times and
    each must leave within 4 x 128 + 200 = 712 cycles of its last beat."""
    async def body():
        env = await soft_env(dut)
        hard = env.make(Desc(nprb=4, nsym=2, layers=4, qm=8, avg=128, cap=128, alloc_num=1), snr_db=10)
        late = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, apr_frac=2, alloc_num=2), snr_db=20)
        await env.submit(hard)
        await env.submit(late)
        inputs = env.spawn(send_inputs(env, [hard, late]))
        await wait_for(env, lambda: 0 in late.rx_cycle, 20_000, "the first received vector of the soft allocation")
        await ClockCycles(dut.clk, APR_DELAY)
        await env.send_apr(late)
        await inputs
        await env.drain()
        env.finish()

        delay = late.apr_beat_cycles[0] - late.rx_cycle[0]
        assert delay >= APR_DELAY, f"the a priori bytes came only {delay} cycles after the first vector"
        nbytes = hard.desc.re_bytes
        in_flight = sum(hard.llr_cycles[(index + 1) * nbytes - 1] > late.rx_cycle[0]
                        for index in range(hard.desc.num_re))
        assert in_flight, "every hard RE had left before the a priori wait began"
        latencies = hard_latencies(env, hard)
        assert len(latencies) == hard.desc.num_re, f"{len(latencies)} hard REs timed"
        assert env.sb.latency_checked == hard.desc.num_re + late.desc.num_re
        env.log.info(f"{in_flight} hard REs in flight when the wait began, worst hard latency {max(latencies)} "
                     f"cycles against {4 * hard.desc.cap + 200}")
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_one_apr_beat_completes_many_res(dut):
    """60 scrambled hard REs with A = C = 512 at 0 dB keep 60 contexts busy. Behind them a cap-64 soft allocation of
    L = 1 and QPSK, eight REs to an a priori beat, has its bytes held until 31 received vectors wait, and then sent
    back to back. Every RE must leave within 4C + 200 cycles of the later of its own beats and the a priori beats ahead
    of it."""
    async def body():
        env = await soft_env(dut)
        busy = env.make(Desc(nprb=5, layers=4, qm=8, avg=512, cap=512, alloc_num=1), snr_db=0,
                        re_fn=lambda index, re_rec: env.source.scramble(re_rec))
        # A cap below 64 would hold the soft vectors until the hard REs have left, because the LLR bytes
        # pending ahead of an RE must fit in 64 C
        light = env.make(soft(nprb=3, layers=1, qm=2, avg=4, cap=64, apr_frac=3, alloc_num=2), snr_db=10)
        await env.submit(busy)
        await env.submit(light)
        inputs = env.spawn(send_inputs(env, [busy, light]))
        await wait_for(env, lambda: len(light.rx_cycle) >= WAITING, 20_000, f"{WAITING} soft received vectors")
        await env.send_apr(light)
        await inputs
        await env.drain()
        env.finish()

        first = light.apr_beat_cycles[0]
        waiting = sum(cycle < first for cycle in light.rx_cycle.values())
        assert waiting >= WAITING, f"only {waiting} received vectors waited for the first a priori beat"
        assert env.sb.latency_checked == busy.desc.num_re + light.desc.num_re
        latencies = [record.latency for record in records_of(env, light)]
        env.log.info(f"a priori beats taken at {[cycle - first for cycle in light.apr_beat_cycles]} after the "
                     f"first, {waiting} vectors waiting; worst soft latency {max(latencies)} cycles against "
                     f"{4 * light.desc.cap + 200}")
    await bounded(dut, body(), 100_000)


# ZERO DIAGONAL
@cocotb.test()
async def test_zero_diagonal_soft(dut):
    """Twin channel columns give a zero R diagonal in soft allocations with POST 0 and 1 and random a priori
    LLRs, and with POST 1 and every a priori LLR at zero. The zero-diagonal layers follow the LLR rules, so every
    RE matches the model and the zero-diagonal layers do not all leave zeros."""
    async def body():
        env = await soft_env(dut)
        common = dict(nprb=2, layers=4, qm=4, radius=4, frac=3, apr_frac=3, avg=64, cap=256)
        allocs = [env.make(soft(order=0, post=post, alloc_num=1 + post, **common), snr_db=20,
                           channel_fn=twin_columns) for post in (False, True)]
        zero = env.make(soft(order=2, post=True, alloc_num=3, **common), snr_db=20, channel_fn=twin_columns)
        zero.la = [[0] * zero.desc.re_bytes for _ in zero.res]
        zero.apr_beats = apr_stream_beats(zero.desc, zero.la)
        allocs.append(zero)
        await env.run(allocs)
        env.finish()
        for alloc in allocs:
            flagged = [record for record in records_of(env, alloc)
                       if record.det is not None and any(record.det.qr.zdiag)]
            assert flagged, f"allocation {alloc.tag}: the twin columns gave no zero diagonal"
            assert all(record.stat["zdiag"] for record in flagged), "ZDIAG missing"
            qm = alloc.desc.qm
            nonzero = 0
            for record in flagged:
                layer = record.det.qr.order[record.det.qr.zdiag.index(True)]
                nonzero += any(record.llr[layer * qm:(layer + 1) * qm])
            env.log.info(f"allocation {alloc.tag}, POST {int(alloc.desc.post)}: {nonzero} of {len(flagged)} "
                         f"zero-diagonal layers have nonzero LLRs")
            assert nonzero, f"allocation {alloc.tag}: every zero-diagonal layer left all-zero LLRs"
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


# BEAT INDEX
@cocotb.test()
async def test_apr_lost_run_of_beats(dut):
    """L = 4 and 256-QAM, two a priori beats to an RE, with beats 10 to 25 lost. Beat 26 then carries an index
    that equals the expected 10 in its low four bits. The allocation ends on the a priori stream with one
    AMISORDER, REs 5 on run with zero a priori and carry ZAPR, each later beat is one AMISORDER event, and the
    next allocation runs with its own bytes."""
    async def body():
        env = await soft_env(dut)
        alloc = env.make(soft(nprb=2, layers=4, qm=8, avg=8, cap=32, apr_frac=2, alloc_num=5), snr_db=25)
        after = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, post=True, alloc_num=6))
        lost = range(10, 26)
        assert (alloc.apr_beats[lost.stop].user ^ lost.start) & 0xF == 0
        beats = [beat for position, beat in enumerate(alloc.apr_beats) if position not in lost]
        view = await run_apr(env, [alloc, after], beats + after.apr_beats)
        events = len(alloc.apr_beats) - lost.stop
        assert view.amisorder == events and view.events == events, f"view counts {view}, {events} expected"
        zapr = [record.index for record in records_of(env, alloc) if record.stat["zapr"]]
        assert zapr == list(range(lost.start // 2, alloc.desc.num_re)), f"ZAPR on REs {zapr}"
        assert not erased_res(env, alloc) and not erased_res(env, after)
        await check_registers(env, view)
    await bounded(dut, body(), 100_000)


# SYMBOL COST
@cocotb.test()
async def test_symbol_cost_width(dut):
    """2-layer 256-QAM REs with every a priori byte at +-127, FA 0, nv_m 4,095, nv_e 15 and channel columns below
    2^12, so the group exponent is 4 and every bit costs 2^24 - 1. A symbol against all eight bits costs
    134,217,720, which needs 27 bits. Unlimited search must match the model and give an exhaustive a posteriori
    point, and the case must contain an RE whose point changes when the symbol cost wraps at 26 bits."""
    async def body():
        env = await soft_env(dut)
        rng = random.Random(env.seed + 60)
        amps = model.amplitudes(8)

        def small_columns(sym, group, H):
            rows = [[(rng.randint(-4095, 4095), rng.randint(-4095, 4095)) for _ in range(2)] for _ in range(4)]
            rows[0][0] = (4000, rows[0][0][1])
            return tuple(tuple(row) for row in rows)

        def far_vector(index, re_rec):
            H = re_rec.H
            level = rng.choice((3, 5, 7))
            t, u = rng.choice(amps), rng.choice(amps)
            y = []
            for a in range(4):
                (h0_re, h0_im), (h1_re, h1_im) = H[a]
                y.append((sat16(h1_re * level - h1_im * level + h0_re * t - h0_im * u),
                          sat16(h1_re * level + h1_im * level + h0_re * u + h0_im * t)))
            re_rec.y = tuple(y)
            re_rec.nv = 0xFFFF
            return re_rec

        desc = soft(nprb=1, layers=2, qm=8, order=0, radius=model.RADIUS_NONE, unlimited=True, frac=0, apr_frac=0,
                    post=True, alloc_num=7)
        alloc = env.make(desc, channel_fn=small_columns, re_fn=far_vector)
        alloc.la = [[rng.choice((-127, 127)) for _ in range(desc.re_bytes)] for _ in alloc.res]
        alloc.apr_beats = apr_stream_beats(desc, alloc.la)
        await env.run([alloc])
        env.finish()

        separating = 0
        for record in records_of(env, alloc):
            qr, rot = record.det.qr, record.det.rot
            assert qr.sh == 4 and (rot.nv_m, rot.nv_e) == (4095, 15), f"RE {record.index}: sh {qr.sh}"
            costs = model.apriori_inputs(qr, rot, alloc.apr_taken[record.index], desc.qm, desc.apr_frac)[1]
            assert set(costs) == {model.COST_MAX}, f"RE {record.index}: costs {set(costs)}"
            _, points = posterior_points(qr, rot, desc.qm, alloc.apr_taken[record.index], desc.apr_frac)
            hard = [(record.stat["hard"] >> bit) & 1 for bit in range(desc.re_bytes)]
            assert hard in points, f"RE {record.index}: HARD is not an exhaustive a posteriori point"
            _, narrow = posterior_points(qr, rot, desc.qm, alloc.apr_taken[record.index], desc.apr_frac,
                                         cost_width=COST_WIDTH - 1)
            separating += not any(point in points for point in narrow)
        env.log.info(f"{separating} of {desc.num_re} REs change their point under a 26-bit symbol cost")
        assert separating, "no RE of the case tells a 27-bit symbol cost from a 26-bit one"
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 100_000)


# PENDING SOFT DESCRIPTOR
@cocotb.test()
async def test_single_soft_allocation(dut):
    """One soft allocation of 12 a priori beats alone in the queue, its a priori stream sent ahead of its received
    vectors. The descriptor stays pending until its last beat, so every beat is taken, and from the cycle after
    that beat nothing is pending and s_axis_apr_tready stays low."""
    async def body():
        env = await soft_env(dut)
        alloc = env.make(soft(nprb=2, layers=2, qm=4, avg=16, cap=64, apr_frac=1, alloc_num=9))
        assert len(alloc.apr_beats) == 12
        await env.submit(alloc)
        apr_task = env.spawn(env.send_apr(alloc))
        await wait_for(env, lambda: apr_task.done(), 2000, "taking every a priori beat of the one soft allocation")
        for _ in range(40):
            await FallingEdge(dut.clk)
            assert not int(dut.s_axis_apr_tready.value), "s_axis_apr_tready high with no soft descriptor pending"
        await env.send(alloc)
        await env.drain()
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 50_000)


# LOST FLAGGED BEAT
@cocotb.test()
async def test_apr_lost_flag(dut):
    """The flag of a soft allocation's first a priori beat is lost and only hard allocations follow. Each of its
    beats is dropped as one AMISORDER event, and its REs hold the hard allocations behind them, so nothing leaves.
    A later soft allocation's flagged beat skips it with one more AMISORDER, its REs leave erased, and every
    allocation behind it leaves correct."""
    async def body():
        env = await soft_env(dut)
        lost = env.make(soft(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=11))
        hards = [env.make(Desc(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=12 + index)) for index in range(2)]
        held = [lost] + hards
        for alloc in held:
            await env.submit(alloc)
        beats = list(lost.apr_beats)
        beats[0] = replace(beats[0], user=beats[0].user & ~APR_FLAG)
        inputs = env.spawn(send_inputs(env, held))
        await env.apr.send(beats)
        await quiet(env, lambda: env.driver.accepted)

        assert not env.llr.beats, "an RE left while the lost soft allocation held the block"
        assert not inputs.done(), "the input stream took every received vector behind the held REs"
        assert await env.apb.read(REG_ERR) == ERR_AMISORDER
        assert await env.apb.read(REG_ERR_COUNT) == len(beats), "one AMISORDER event per dropped beat"
        assert int(dut.irq.value), "irq low while the dropped beats' AMISORDER is enabled"

        rescue = env.make(soft(nprb=1, layers=3, qm=2, avg=16, cap=64, post=True, alloc_num=15))
        await env.submit(rescue)
        await env.apr.send(rescue.apr_beats)
        await inputs
        await env.send(rescue)
        await env.drain()
        env.finish()
        view = env.sb.apr_view()
        assert view.amisorder == len(beats) + 1 and view.events == len(beats) + 1, f"view counts {view}"
        assert len(erased_res(env, lost)) == lost.desc.num_re, "REs of the lost allocation not erased"
        for alloc in hards + [rescue]:
            assert not erased_res(env, alloc), f"allocation {alloc.tag} left erased REs"
        await check_registers(env, view)
    await bounded(dut, body(), 60_000)
