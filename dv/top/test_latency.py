import cocotb
from cocotb.triggers import ClockCycles

from hsd_env import (REG_CTRL, REG_STATUS, Beat, Desc, Env, apply_view, bounded, decode_status, env_int, now)

ENGINE_CONTEXTS = 64
RELEASE_WAITS = 2  # the block leaves reset at the third rising edge after rst_n rises
EARLY_CUT = 8  # nodes left of the grant that show a cut by a broadcast, not by the RE's own time
LEAD = 48  # cycles between a broadcast and the own finish-by time of the oldest RE it cuts


def bound(desc):
    return 4 * desc.cap + 200


def finish_by(desc):
    return 4 * desc.cap + 120


# STIMULUS
def hard(env, number, nprb=6, nsym=1):
    """4-layer 256-QAM REs at 0 dB without a radius and with AVG = CAP = 512, which search until they are cut.
    Scrambled received vectors were tried first, but some of them exhaust their tree in under 100 nodes."""
    desc = Desc(nprb=nprb, nsym=nsym, layers=4, qm=8, group=12, order=2, radius=0, frac=3, clip=127, avg=512,
                cap=512, alloc_num=number)
    return env.make(desc, snr_db=0)


def rank1(env, number, cap=4, nprb=2, nsym=2):
    desc = Desc(nprb=nprb, nsym=nsym, layers=1, qm=2, group=12, order=2, radius=4, frac=3, clip=127,
                avg=max(1, cap // 2), cap=cap, alloc_num=number)
    return env.make(desc, snr_db=20)


async def send_broadcast(env, first, second, offset):
    """Sends the first allocation, then offers the flagged beat of the second, whose cap broadcast cuts the first's
    REs, offset cycles after the first's first received vector. Returns the sender of the second."""
    await env.send(first)
    start = min(first.rx_cycle.values())
    wait = start + offset - now()
    assert wait > 0, f"the first allocation took {now() - start} cycles to send, past the broadcast at {offset}"
    await ClockCycles(env.dut.clk, wait)
    sender = env.spawn(env.send(second))
    while second.first_cycle < 0:
        await ClockCycles(env.dut.clk, 1)
    env.log.info(f"cap {second.desc.cap} broadcast {second.first_cycle - start} cycles after the first received "
                 f"vector of the cap-{first.desc.cap} allocation (asked for {offset})")
    return sender


# CHECKS
def searched(alloc):
    return [index for index in range(alloc.desc.num_re) if index not in alloc.erased]


def broadcast_cuts(alloc):
    """REs cut with at least EARLY_CUT nodes of their grant left, which only a broadcast cap does."""
    return [index for index, stat in enumerate(alloc.stat)
            if stat["cut"] and stat["grant"] - stat["nodes"] >= EARLY_CUT]


def describe(alloc, indices):
    """Arrival, ending, nodes and grant of the given REs, for a failure message."""
    text = []
    for index in indices:
        stat = alloc.stat[index]
        ending = next(name for name in ("done", "exh", "cut", "eras", "nlim") if stat[name])
        text.append(f"RE {index} at {alloc.rx_cycle.get(index)}: {ending} {stat['nodes']}/{stat['grant']}")
    return ", ".join(text)


def check_cuts(alloc, minimum, what):
    cut = broadcast_cuts(alloc)
    others = [index for index in searched(alloc) if index not in cut]
    assert len(cut) >= minimum, f"{what} cut {len(cut)} REs, {minimum} expected; the others: " + \
        describe(alloc, others[:16])
    return cut


def check_timed(env, allocs, stalled=()):
    """Every searched RE of allocs must have had its latency checked, and every one of stalled must have been left
    out as arrived before the sinks were ready again."""
    sb = env.sb
    timed = sum(len(searched(alloc)) for alloc in allocs)
    held = sum(len(searched(alloc)) for alloc in stalled)
    env.log.info(f"{sb.latency_checked} REs timed, worst {sb.latency_max} cycles, {sb.latency_stalled} left out "
                 f"as arrived during a stall")
    assert sb.latency_unknown == 0, f"{sb.latency_unknown} REs without an arrival cycle"
    assert sb.latency_checked == timed and timed > 0, f"{sb.latency_checked} REs timed, {timed} expected"
    assert sb.latency_stalled == held, f"{sb.latency_stalled} REs left out for the stall, {held} expected"


def log_latency(env, alloc, name):
    latencies = [record.latency for record in env.sb.records
                 if record.alloc is alloc and record.latency is not None]
    env.log.info(f"{name}: {len(latencies)} REs, worst latency {max(latencies)} cycles, bound {bound(alloc.desc)}")


# TESTS
@cocotb.test()
async def test_latency_cut_burst_rank1(dut):
    """One cap broadcast cuts all 64 contexts at once, 48 cycles before the oldest cut RE's own finish-by time.
    The 72 REs ahead are 4-layer 256-QAM with cap 512, and the broadcast comes from a rank-1 QPSK allocation at
    group 12 with cap 4, whose REs arrive about one a cycle while the LLR unit takes one every 2 cycles. Sinks are
    always ready, so every RE of both allocations is held to 4 C + 200 cycles."""
    async def body():
        env = Env(dut)
        await env.start()
        wide = hard(env, 1)
        narrow = rank1(env, 2)
        await env.submit(wide)
        await env.submit(narrow)
        sender = await send_broadcast(env, wide, narrow, finish_by(wide.desc) - LEAD)
        await sender
        await env.drain()
        env.finish()

        cut = check_cuts(wide, ENGINE_CONTEXTS, "the broadcast")
        dut._log.info(f"{len(cut)} REs cut by the broadcast")
        arrivals = sorted(narrow.rx_cycle.values())
        spacing = [later - earlier for earlier, later in zip(arrivals, arrivals[1:])]
        dut._log.info(f"rank-1 REs arrived {spacing} cycles apart")
        assert spacing.count(1) >= 16, "rank-1 REs never arrived one a cycle"
        log_latency(env, wide, "cap-512 allocation")
        log_latency(env, narrow, "cap-4 allocation")
        check_timed(env, [wide, narrow])
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cut_burst_sink_stall(dut):
    """Both sinks are held while a cap-16 broadcast cuts 64 contexts at once, so the cut REs wait in the reorder
    buffer and the admission limit stops the input. Once the sinks are released, a cap-512 allocation follows the
    cap-16 one and a cap-8 broadcast cuts its REs in a burst while the first burst drains. Latency is promised only
    while the sinks are ready, so the REs whose received vector arrived before the release are left out (the first
    cap-512 allocation), and every RE that arrived after it is held to 4 C + 200 cycles (the cap-16, second cap-512
    and cap-8 allocations)."""
    async def body():
        env = Env(dut)
        await env.start()
        wide = hard(env, 1)
        middle = env.make(Desc(nprb=1, nsym=2, layers=2, qm=4, group=6, order=2, radius=4, frac=3, avg=8, cap=16,
                               alloc_num=2), snr_db=15)
        after = hard(env, 3, nprb=2)
        last = rank1(env, 4, cap=8, nprb=1)
        for alloc in (wide, middle, after, last):
            await env.submit(alloc)

        # Stall, then the broadcast
        env.llr.set_ready(hold=True)
        env.stat.set_ready(hold=True)
        sender = await send_broadcast(env, wide, middle, 1000)
        waited = 0
        while env.llr.pending is None:
            await ClockCycles(dut.clk, 1)
            waited += 1
            assert waited < 2000, "no LLR beat was offered after the broadcast"
        await ClockCycles(dut.clk, 1500)
        assert not middle.rx_cycle, "received vectors were taken while the cut REs filled the output"

        # Release, then the second burst
        release = now()
        env.sb.ready_since = release
        env.llr.set_ready()
        env.stat.set_ready()
        await sender
        await (await send_broadcast(env, after, last, 250))
        await env.drain()
        env.finish()

        first_cut = check_cuts(wide, ENGINE_CONTEXTS, "the broadcast during the stall")
        second_cut = check_cuts(after, after.desc.num_re, "the broadcast after the stall")
        dut._log.info(f"{len(first_cut)} REs cut during the stall, {len(second_cut)} after it; first received "
                      f"vector after the release {min(middle.rx_cycle.values()) - release} cycles later, second "
                      f"broadcast {last.first_cycle - release} cycles after the release")
        assert all(cycle >= release for alloc in (middle, after, last) for cycle in alloc.rx_cycle.values())
        for alloc, name in ((middle, "cap-16"), (after, "second cap-512"), (last, "cap-8")):
            log_latency(env, alloc, f"{name} allocation")
        check_timed(env, [middle, after, last], stalled=[wide])
    await bounded(dut, body(), 60_000)


def break_symbols(alloc):
    """Symbol 2 ends with tlast after its first group, and symbol 3 has a misordered beat after the sixth received
    vector of its first group, with the rest of the symbol sent as it was."""
    desc = alloc.desc
    per_group = desc.layers + desc.group
    per_symbol = per_group * desc.re_per_sym // desc.group
    beats = alloc.beats
    short_end = 2 * per_symbol + per_group - 1
    misorder_at = 3 * per_symbol + desc.layers + 6
    stray = Beat(beats[misorder_at].data, 5 | 3 << 3, 0)
    beats[short_end].last = 1
    alloc.beats = beats[:short_end + 1] + beats[3 * per_symbol:misorder_at] + [stray] + beats[misorder_at:]


@cocotb.test()
async def test_latency_erasures_among_cuts(dut):
    """A cap-512 allocation of four symbols whose third symbol ends early with tlast and whose fourth has a
    misordered beat, so erased REs sit between searched ones. A cap-4 broadcast, whose flagged beat also closes the
    broken allocation, cuts all 64 contexts, and the erasures of the last symbol meet the cut completions at the
    LLR unit. Sinks are always ready, so every searched RE is held to 4 C + 200 cycles."""
    async def body():
        env = Env(dut)
        await env.start()
        wide = hard(env, 1, nprb=2, nsym=4)
        narrow = rank1(env, 2)
        break_symbols(wide)
        view = apply_view([wide, narrow], wide.beats + narrow.beats)
        per_symbol = wide.desc.re_per_sym
        expected = set(range(2 * per_symbol + 12, 3 * per_symbol)) | set(range(3 * per_symbol + 6, 4 * per_symbol))
        assert view.short == 1 and view.dropped > 0 and all(view.started), "the stream errors are not as planned"
        assert wide.erased == expected and not narrow.erased, f"erased {sorted(wide.erased)}"
        assert all(wide.used[index] == (re.H, re.y, re.nv) for index, re in enumerate(wide.res)
                   if index not in wide.erased), "a searched RE is not timed from its own beat"

        await env.submit(wide)
        await env.submit(narrow)
        sender = await send_broadcast(env, wide, narrow, finish_by(wide.desc) - LEAD)
        await sender
        await env.drain()
        env.finish()

        cut = check_cuts(wide, ENGINE_CONTEXTS, "the broadcast")
        erased = sorted(wide.erased)
        dut._log.info(f"{len(cut)} REs cut by the broadcast, {len(erased)} erased")
        assert all(wide.stat[index]["eras"] for index in erased)
        assert min(cut) < erased[0] < max(cut), "no erased RE lies between cut REs"
        log_latency(env, wide, "broken cap-512 allocation")
        log_latency(env, narrow, "cap-4 allocation")
        check_timed(env, [wide, narrow])
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cap4_behind_cap512(dut):
    """A cap-4 allocation sent right behind a cap-512 one, both 4-layer 256-QAM at 30 dB with the recommended
    settings, where a few hard REs draw top-ups towards their cap and the cap-4 broadcast cuts the REs still
    searching. Sinks are always ready, so every RE is held to 4 C + 200 cycles."""
    async def body():
        env = Env(dut)
        await env.start()
        settings = dict(layers=4, qm=8, group=4, order=2, radius=4, frac=3, clip=127)
        wide = env.make(Desc(nprb=env_int("HSD_LATENCY_PRB", 4, 12), nsym=2, avg=64, cap=512, alloc_num=1,
                             **settings), snr_db=30)
        narrow = env.make(Desc(nprb=2, nsym=1, avg=4, cap=4, alloc_num=2, **settings), snr_db=30)
        await env.submit(wide)
        await env.submit(narrow)
        await env.send(wide)
        await env.send(narrow)
        await env.drain()
        env.finish()

        in_flight = sum(cycle > min(narrow.rx_cycle.values()) for cycle in wide.llr_cycles[31::32])
        cut = sum(stat["cut"] for stat in wide.stat)
        borrowed = sum(stat["grant"] > wide.desc.avg for stat in wide.stat)
        dut._log.info(f"cap-4 allocation offered {narrow.first_cycle - wide.beat_cycles[-1]} cycles after the last "
                      f"cap-512 beat, {in_flight} cap-512 REs still inside then, {cut} cut, {borrowed} with a grant "
                      f"above AVG")
        assert in_flight > 0 and cut > 0, "the cap-4 allocation did not meet cap-512 REs in flight"
        log_latency(env, wide, "cap-512 allocation")
        log_latency(env, narrow, "cap-4 allocation")
        check_timed(env, [wide, narrow])
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_latency_reset_with_completions_pending(dut):
    """Reset a few cycles after the first RE of a burst of 64 cut REs has left, while the other completions wait
    for the LLR unit. An APB read and the flagged beat of new traffic are presented in the first cycle after rst_n
    rises. Nothing from before the reset may leave, and the same cut burst run again after the reset holds every RE
    to 4 C + 200 cycles and the counters count only it."""
    async def body():
        env = Env(dut)
        await env.start()
        wide = hard(env, 1)
        narrow = rank1(env, 2)
        await env.submit(wide)
        await env.submit(narrow)
        await send_broadcast(env, wide, narrow, 1000)
        waited = 0
        while not env.llr.beats:
            await ClockCycles(dut.clk, 1)
            waited += 1
            assert waited < 2000, "no LLR beat left after the broadcast"
        await ClockCycles(dut.clk, 8)

        # Reset with completions pending
        left = len(env.sb.llr_bytes) // wide.desc.re_bytes
        stats = [decode_status(beat[1]) for beat in env.stat.beats]
        early = [stat for stat in stats if stat["cut"] and stat["grant"] - stat["nodes"] >= EARLY_CUT]
        dut._log.info(f"reset with {left} of {wide.desc.num_re} REs out, {len(early)} of them cut by the broadcast")
        assert early and left < ENGINE_CONTEXTS // 4, "reset did not land on a burst of pending completions"
        env.driver.abort = env.driver.busy
        await env.assert_reset(6)
        reset_end = now()
        again = hard(env, 5)
        behind = rank1(env, 6)
        beat = env.spawn(env.send(again))
        status, error = await env.apb._access(REG_STATUS, False, first_edge=False)
        assert (status, error) == (0, 0), f"first read after reset: STATUS 0x{status:08x}, pslverr {error}"
        assert env.apb.last_waits == RELEASE_WAITS, \
            f"first read after reset took {env.apb.last_waits} wait states, expected {RELEASE_WAITS}"

        # Traffic again
        await env.apb.write(REG_CTRL, 1)
        await env.submit(again)
        await env.submit(behind)
        await beat
        stale = [cycle for cycle, *_ in env.llr.beats + env.stat.beats
                 if reset_end <= cycle < min(again.rx_cycle.values())]
        assert not stale, f"{len(stale)} beats left after reset before the new traffic"
        assert again.tag == 0, f"first allocation after reset has tag {again.tag}"
        start = min(again.rx_cycle.values())
        offset = finish_by(again.desc) - LEAD
        await ClockCycles(dut.clk, max(1, start + offset - now()))
        await env.send(behind)
        await env.drain()
        await env.check_counters()
        env.finish()

        cut = check_cuts(again, ENGINE_CONTEXTS, "the broadcast after reset")
        dut._log.info(f"after reset: {len(cut)} REs cut by the broadcast")
        log_latency(env, again, "cap-512 allocation after reset")
        log_latency(env, behind, "cap-4 allocation after reset")
        check_timed(env, [again, behind])
    await bounded(dut, body(), 60_000)
