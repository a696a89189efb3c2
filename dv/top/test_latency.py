from collections import namedtuple
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from hsd_env import (KIND_RX, REG_CTRL, REG_STATUS, Alloc, Beat, Desc, Env, apply_view, apr_stream_beats, bounded,
                     decode_status, detect, env_int, has_port, now, stream_beats)

ENGINE_CONTEXTS = 64
RELEASE_WAITS = 2  # the block leaves reset at the third rising edge after rst_n rises
EARLY_CUT = 8  # nodes left of the grant that show a cut by a broadcast, not by the RE's own time
LEAD = 48  # cycles between a broadcast and the own finish-by time of the oldest RE it cuts
STALL_CYCLES = 400
DRAWS = 8  # draws of 12 REs on one channel before it is given up
WAITING = 31  # REs that may wait between ingest and dispatch
LINE_RATE_WAIT = 129  # 31 waiting REs at 4.186 cycles each
WAITING_SOFT = 39  # the same behind a soft RE at L >= 2
LINE_RATE_WAIT_SOFT = 163
QR_SPACING = 16  # cycles between groups taken by QR

Sample = namedtuple("Sample", "offered taken stalled llr_stalled")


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


def stubborn(env, number, layers, qm, cap, nprb, snr_db=0, soft=False, order=2):
    """REs without a radius and with AVG = CAP whose search the model does not finish within the cap, so every one
    searches until its grant or its finish-by time ends it. Each RE is drawn again on its group's channel until it
    qualifies, because at 0 dB about half of the 4-layer 16-QAM REs at cap 512 and most 2-layer 64-QAM REs at
    cap 96 exhaust their tree in time. A soft RE qualifies with its own a priori bytes."""
    desc = Desc(nprb=nprb, nsym=1, layers=layers, qm=qm, group=12, order=order, radius=0, frac=3, clip=127, avg=cap,
                cap=cap, alloc_num=number, soft=soft)
    source = env.source
    scale, _ = source.scale(desc, snr_db)
    one = replace(desc, nprb=1)
    res = []
    apriori = []
    while len(res) < desc.num_re:
        channel = source.channel(desc, scale)
        group = []
        for _ in range(DRAWS):
            made = source.make(one, snr_db, channel_fn=lambda sym, index, drawn: channel)
            for position, re_rec in enumerate(made.res):
                la = made.la[position] if soft else None
                pilot = group[0][0].y if group else re_rec.y
                if detect(desc, (channel, re_rec.y, re_rec.nv), pilot, node_limit=cap, la=la).res.ending != "done":
                    group.append((re_rec, la))
            if len(group) >= desc.group:
                res.extend(re_rec for re_rec, _ in group[:desc.group])
                apriori.extend(la for _, la in group[:desc.group])
                break

    for index, re_rec in enumerate(res):
        re_rec.sym = index // desc.re_per_sym
        re_rec.group = index % desc.re_per_sym // desc.group
    alloc = Alloc(desc=desc, res=res, snr_db=snr_db)
    alloc.beats = stream_beats(desc, res)
    alloc.used = [(re_rec.H, re_rec.y, re_rec.nv) for re_rec in res]
    if soft:
        alloc.la = apriori
        alloc.apr_beats = apr_stream_beats(desc, apriori)
    return alloc


def cut_last_group(alloc, received):
    """Sets tlast on the given received vector of the last group and drops the beats after it, so the rest of the
    group is erased (SHORT)."""
    end = len(alloc.beats) - alloc.desc.group + received - 1
    alloc.beats = alloc.beats[:end + 1]
    alloc.beats[end].last = 1


async def watch_ports(env, samples):
    """Records at every rising edge whether a received vector was offered and taken and whether an output was
    stalled (tvalid high, tready low)."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        offered = int(dut.s_axis_tvalid.value) and (int(dut.s_axis_tuser.value) & 7) == KIND_RX
        taken = bool(offered and int(dut.s_axis_tready.value))
        stalls = [bool(int(getattr(dut, f"{port}_tvalid").value) and not int(getattr(dut, f"{port}_tready").value))
                  for port in ("m_axis_llr", "m_axis_stat")]
        samples[now()] = Sample(bool(offered), taken, any(stalls), stalls[0])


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


def log_latency(env, alloc, name, indices=None):
    latencies = [record.latency for record in env.sb.records
                 if record.alloc is alloc and record.latency is not None
                 and (indices is None or record.index in indices)]
    worst = max(latencies)
    env.log.info(f"{name}: {len(latencies)} REs, worst latency {worst} cycles, bound {bound(alloc.desc)}, margin "
                 f"{bound(alloc.desc) - worst}")


def stall_spacing(samples):
    """Cycles that took a received vector right after a cycle that took one while an output was stalled, and the
    number of cycles that held back an offered received vector after such a take."""
    doubled = []
    held_back = 0
    for cycle, sample in samples.items():
        before = samples.get(cycle - 1)
        if before is None or not (before.taken and before.stalled):
            continue
        if sample.taken:
            doubled.append(cycle)
        elif sample.offered:
            held_back += 1
    return doubled, held_back


def trimmed_or_cut(alloc, indices):
    return [index for index in indices
            if alloc.stat[index]["cut"] or alloc.stat[index]["grant"] < alloc.desc.avg]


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


@cocotb.test()
async def test_latency_stall_stamps(dut):
    """Stall stamps: REs accepted while an output is stalled must get time stamps at least two counts apart, so
    their finish-by times do not all come at once after the stall. A few rank-1 REs hold the egress head with the
    LLR sink stalled for 400 cycles. Meanwhile a 4-layer 16-QAM allocation at 0 dB without a radius and with
    AVG = CAP = 512, whose REs never exhaust their tree in 512 nodes, starts and fills the 64 contexts with 20 REs
    waiting behind them. Right after the release a rank-1 allocation with cap 64 follows, whose broadcast moves the
    finish-by times of the held REs to within the next 400 cycles. Only the REs that arrived after the release are
    held to 4 C + 200 cycles."""
    async def body():
        env = Env(dut)
        await env.start()
        samples = {}
        env.spawn(watch_ports(env, samples))
        head = rank1(env, 1, nprb=1, nsym=1)
        held = stubborn(env, 2, layers=4, qm=4, cap=512, nprb=7)
        after = rank1(env, 3, cap=64, nprb=2, nsym=1)
        for alloc in (head, held, after):
            await env.submit(alloc)

        # Stall at the egress head
        # Hold the LLR sink alone. With the status sink held too, no LLR beat of these 2-byte REs is offered,
        # which the interface allows because a held sink can hold the other port.
        env.llr.set_ready(hold=True)
        await env.send(head)
        waited = 0
        while env.llr.pending is None:
            await ClockCycles(dut.clk, 1)
            waited += 1
            assert waited < 2000, "the rank-1 REs never reached the LLR output"
        stall_start = min(cycle for cycle, sample in samples.items() if sample.llr_stalled)

        # Held allocation during the stall
        await env.send(held)
        await ClockCycles(dut.clk, max(1, stall_start + STALL_CYCLES - now()))
        release = now()
        assert not env.llr.beats, "an LLR beat left during the stall"
        assert all(sample.llr_stalled for cycle, sample in samples.items() if stall_start <= cycle < release), \
            "the LLR output was not stalled throughout"

        # Release, then the next allocation
        env.sb.ready_since = release
        env.llr.set_ready()
        await env.send(after)
        await env.drain()
        env.finish()

        arrivals = sorted(held.rx_cycle.values())
        in_stall = [cycle for cycle in arrivals
                    if stall_start < cycle < release and cycle in samples and samples[cycle].stalled]
        doubled, held_back = stall_spacing(samples)
        dut._log.info(f"LLR output stalled for {release - stall_start} cycles from cycle {stall_start}; "
                      f"{len(in_stall)} of {held.desc.num_re} held REs taken in stalled cycles between "
                      f"{arrivals[0] - stall_start} and {arrivals[-1] - stall_start} cycles into the stall, "
                      f"{held_back} offered received vectors held back after a stalled take")
        assert held.first_cycle > stall_start, "the held allocation started before the stall"
        assert len(in_stall) == held.desc.num_re, \
            f"{held.desc.num_re - len(in_stall)} held REs were taken outside the stall"
        assert not doubled, f"received vectors taken in back-to-back cycles during a stall at {doubled[:8]}"
        assert held_back >= held.desc.num_re // 2, \
            f"only {held_back} received vectors were held back after a stalled take"

        searched_held = searched(held)
        ended = trimmed_or_cut(held, searched_held)
        done = [index for index in searched_held if held.stat[index]["done"]]
        untrimmed = [index for index in searched_held if held.stat[index]["grant"] >= held.desc.avg]
        dut._log.info(f"held REs: {len(ended)} of {len(searched_held)} cut or trimmed, "
                      f"{len(searched_held) - len(untrimmed)} trimmed at dispatch, {len(done)} exhausted their tree")
        assert not done, "held REs exhausted their tree: " + describe(held, done[:8])
        assert len(ended) == len(searched_held), "held REs neither cut nor trimmed: " + \
            describe(held, [index for index in searched_held if index not in ended][:8])
        assert all(cycle >= release for cycle in after.rx_cycle.values())
        log_latency(env, after, "cap-64 allocation after the release")
        check_timed(env, [after], stalled=[head, held])

        # No context frees before the cap-64 broadcast, so every RE past the first 64 is dispatched after it, with
        # its finish-by time fewer than 4 x 512 counts ahead.
        assert len(untrimmed) <= ENGINE_CONTEXTS, "REs past the 64 contexts dispatched with an untrimmed grant: " + \
            describe(held, untrimmed[ENGINE_CONTEXTS:])
    await bounded(dut, body(), 60_000)


async def densest_burst(dut, soft):
    """Runs the densest burst of the first latency table behind 64 busy cap-512 contexts: as many rank-2 64-QAM
    REs at group 12 with AVG = CAP = 96 as the admission limit lets wait, whose trees run past 96 nodes in the
    model. Sinks are always ready, so every RE is held to 4 C + 200 cycles."""
    waiting = WAITING_SOFT if soft else WAITING
    line_rate_wait = LINE_RATE_WAIT_SOFT if soft else LINE_RATE_WAIT
    env = Env(dut)
    await env.start()
    samples = {}
    env.spawn(watch_ports(env, samples))
    early = stubborn(env, 1, layers=4, qm=4, cap=512, nprb=6, order=0 if soft else 2)
    cut_last_group(early, ENGINE_CONTEXTS % early.desc.group)
    burst = stubborn(env, 2, layers=2, qm=6, cap=96, nprb=4 if soft else 3, soft=soft)
    view = apply_view([early, burst], early.beats + burst.beats)
    assert view.short == 1 and not burst.erased, "the stream errors are not as planned"
    assert len(searched(early)) == ENGINE_CONTEXTS, f"{len(searched(early))} searched REs ahead of the burst"

    await env.submit(early)
    await env.submit(burst)
    decoder = env.spawn(env.send_apr(burst)) if soft else None
    await env.send(early)

    # Burst once the early REs have all been loaded, because a broadcast in the cycle before a load would trim that
    # RE's grant. Behind the soft burst the early REs take natural order, whose QR is 33 cycles shorter, so the
    # burst can start sooner and its 39th RE still waits the line-rate time of 39. In minimum-residual order the
    # last early REs load about 125 cycles after their beats, too late for both.
    await ClockCycles(dut.clk, 100 if soft else 144)
    await env.send(burst)
    if decoder is not None:
        await decoder
    await env.drain()
    env.sb.check_all()

    dense = list(range(waiting))
    arrivals = [burst.rx_cycle[index] for index in dense]
    span = arrivals[-1] - arrivals[0]
    earliest_cut = min(early.rx_cycle.values()) + finish_by(burst.desc)
    wait = earliest_cut - arrivals[-1]
    at_once = sum(cycle < earliest_cut for cycle in burst.rx_cycle.values())
    stalled = sum(sample.stalled for sample in samples.values())
    ended = trimmed_or_cut(burst, dense)
    early_ends = [index for index in searched(early) if not early.stat[index]["cut"]]
    grants = sorted(burst.stat[index]["grant"] for index in dense)
    late_apr = [index for index in range(burst.desc.num_re)
                if soft and burst.apr_settle[index] >= burst.rx_cycle[index]]
    first = min(early.rx_cycle.values())
    dut._log.info(f"from the first cap-512 received vector: last cap-512 beat {early.beat_cycles[-1] - first}, "
                  f"burst flagged beat {burst.first_cycle - first}, burst REs {arrivals[0] - first} to "
                  f"{max(burst.rx_cycle.values()) - first}, earliest cut {earliest_cut - first}, a priori beats "
                  f"{[cycle - first for cycle in burst.apr_beat_cycles][-4:]}")
    dut._log.info(f"{len(dense)} burst REs arrived within {span} cycles, each waiting at least {wait} cycles "
                  f"for a context; {len(ended)} trimmed or cut with grants {grants[0]} to {grants[-1]}; "
                  f"{stalled} stalled output cycles; {at_once} burst REs in before the earliest cut")
    log_latency(env, early, "cap-512 allocation")
    log_latency(env, burst, "dense burst", dense)
    log_latency(env, burst, "cap-96 allocation")
    env.finish()

    assert span <= (44 if soft else 40), f"the burst took {span} cycles to arrive"
    assert not late_apr, f"a priori bytes of REs {late_apr[:8]} came in after their received vectors"
    assert not early_ends, "early REs ended before their finish-by time: " + describe(early, early_ends[:8])
    assert wait >= line_rate_wait, f"the burst REs waited only {wait} cycles"
    if soft:
        # Admission counts the REs waiting before it takes one, so a 40th may join 39.
        assert waiting <= at_once <= waiting + 1, f"{at_once} burst REs waited between ingest and dispatch at once"
    assert len(ended) == len(dense), "burst REs neither trimmed nor cut: " + \
        describe(burst, [index for index in dense if index not in ended][:8])
    assert stalled == 0, f"an output stalled in {stalled} cycles"
    check_timed(env, [early, burst])


@cocotb.test()
async def test_latency_densest_burst(dut):
    """Densest burst without a stall: 31 rank-2 64-QAM REs at group 12 with AVG = CAP = 96 arrive within about
    34 cycles while all 64 contexts hold cap-512 REs of an earlier 4-layer 16-QAM allocation, whose last group is
    cut short to leave exactly 64 searched REs. The burst REs wait at least 129 cycles for a context, are trimmed
    or cut, and their trees are larger than their grants, so they end together near their finish-by times, faster
    than the LLR unit takes them."""
    await bounded(dut, densest_burst(dut, soft=False), 60_000)


@cocotb.test()
async def test_latency_densest_burst_soft(dut):
    """The densest burst at the soft admission limit: 39 soft rank-2 64-QAM REs at group 12 in minimum-residual
    order arrive within 44 cycles, three groups of 12 and three REs of a fourth, with their a priori bytes in
    first. All 39 wait between ingest and dispatch at once, at least the 163 cycles that 39 REs take at line
    rate, and are trimmed or cut behind the 64 busy contexts, so they end together near their finish-by times."""
    await bounded(dut, densest_burst(dut, soft=True), 60_000)


# SMALLEST CAPS
def smallest_cap(env, number, layers, group, soft=False, nprb=3):
    """QPSK REs in minimum-residual order with AVG = CAP = L, the smallest cap that the descriptor checks allow."""
    desc = Desc(nprb=nprb, nsym=1, layers=layers, qm=2, group=group, order=2, radius=4, frac=3, clip=127,
                avg=layers, cap=layers, alloc_num=number, soft=soft)
    return env.make(desc, snr_db=10)


def log_worst(env, alloc, name):
    """Timing of the latest RE of an allocation, from its received vector."""
    desc = alloc.desc
    records = [record for record in env.sb.records if record.alloc is alloc and record.latency is not None]
    worst = max(records, key=lambda record: record.latency)
    received = alloc.rx_cycle[worst.index]
    left = alloc.llr_cycles[(worst.index + 1) * desc.re_bytes - 1]
    stat = worst.stat
    ending = next(flag for flag in ("done", "exh", "cut", "eras", "nlim") if stat[flag])
    late = sum(record.latency > bound(desc) for record in records)
    env.log.info(f"{name}: worst RE {worst.index}, received {received - alloc.rx_cycle[0]} cycles after RE 0, "
                 f"latency {worst.latency} cycles against {bound(desc)} (margin {bound(desc) - worst.latency}), "
                 f"last LLR byte at F + {left - received - finish_by(desc)}, {ending} with {stat['nodes']} of "
                 f"{stat['grant']} nodes; {late} of {len(records)} REs past the bound")


async def burst_behind_cut(dut, layers, group, soft=False, offset=400):
    """Runs a cap-512 allocation of 72 REs that search until they are cut and a burst of smallest-cap REs whose
    flagged beat comes offset cycles after the first cap-512 received vector, so its cap broadcast cuts all 64
    busy contexts at once. The burst's received vectors are then held by the admission limit of 64 C LLR bytes
    until the cut REs have nearly left, and are taken back to back, at group 4 as fast as QR takes their groups,
    because the first RE of a group waits until QR has taken the group ahead. The a priori bytes of a soft burst
    are offered from its push on. Sinks are always ready, so every RE of both allocations is held to 4 C + 200
    cycles, and the outputs are checked against the model. Returns the span in cycles of the first WAITING + 1
    burst arrivals."""
    env = Env(dut)
    await env.start()
    samples = {}
    env.spawn(watch_ports(env, samples))
    wide = hard(env, 1)
    burst = smallest_cap(env, 2, layers, group, soft)
    name = f"{'soft' if soft else 'hard'} cap-{layers} burst at group {group}"
    await env.submit(wide)
    await env.submit(burst)
    decoder = env.spawn(env.send_apr(burst)) if soft else None
    await (await send_broadcast(env, wide, burst, offset))
    if decoder is not None:
        await decoder
    await env.drain()
    env.sb.check_all()

    cut = check_cuts(wide, ENGINE_CONTEXTS, "the broadcast")
    arrivals = [burst.rx_cycle[index] for index in range(WAITING + 1)]
    span = arrivals[-1] - arrivals[0]
    stalled = sum(sample.stalled for sample in samples.values())
    grants = sorted({burst.stat[index]["grant"] for index in searched(burst)})
    env.log.info(f"{len(cut)} cap-512 REs cut by the broadcast; the first {len(arrivals)} burst REs arrived within "
                 f"{span} cycles from {arrivals[0] - burst.first_cycle} cycles after the broadcast; grants {grants}; "
                 f"{stalled} stalled output cycles")
    late = [index for index in range(burst.desc.num_re)
            if soft and burst.apr_settle[index] >= burst.rx_cycle[index]]
    if soft:
        env.log.info(f"{len(late)} burst REs took a priori bytes in or after the cycle of their received vector")
    log_latency(env, wide, "cap-512 allocation")
    log_worst(env, burst, name)
    env.finish()

    assert not late, f"a priori bytes of REs {late[:8]} came in after their received vectors"
    assert stalled == 0, f"an output stalled in {stalled} cycles"
    assert grants == [layers], f"burst grants {grants}, the cap {layers} expected"
    check_timed(env, [wide, burst])
    return span


def qr_paced(group):
    """Longest span of the first WAITING + 1 burst arrivals at group 4: one group every 16 cycles after the
    first, whose REs come back to back."""
    return QR_SPACING * ((WAITING + 1) // group - 1) + group


@cocotb.test()
async def test_latency_cap2_burst(dut):
    """Densest burst at the smallest cap: 32 rank-2 QPSK REs at group 12 with AVG = CAP = L = 2 arrive within
    about 35 cycles. Rotation takes one RE every 2 cycles, so the last of them reach dispatch after their
    finish-by time and get the grant of L nodes."""
    async def body():
        span = await burst_behind_cut(dut, layers=2, group=12)
        assert span <= 40, f"the burst took {span} cycles to arrive"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cap2_burst_soft(dut):
    """The cap-2 burst at group 12 with soft input. Every a priori byte is in before its RE's received vector, and
    a soft RE with two layers spends one set-up turn more than a hard one."""
    async def body():
        span = await burst_behind_cut(dut, layers=2, group=12, soft=True)
        assert span <= 40, f"the burst took {span} cycles to arrive"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cap2_burst_group4(dut):
    """The cap-2 burst at group 4. A group takes 6 beats, and QR takes one group every 16 cycles, so the first
    RE of each later group waits until QR has taken the group ahead and the burst arrives at QR's rate."""
    async def body():
        span = await burst_behind_cut(dut, layers=2, group=4)
        assert span <= qr_paced(4), f"the burst took {span} cycles to arrive"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cap4_burst_group4(dut):
    """A burst of 4-layer QPSK REs with AVG = CAP = L = 4 at group 4 behind cap-512 work. A group takes 8 beats
    against the 16 cycles of its QR, so the burst arrives at QR's rate, and each RE spends three set-up turns
    before its first leaf."""
    async def body():
        span = await burst_behind_cut(dut, layers=4, group=4)
        assert span <= qr_paced(4), f"the burst took {span} cycles to arrive"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cap4_burst_group4_soft(dut):
    """The cap-4 burst at group 4 with soft input, whose REs spend four set-up turns before their first leaf."""
    async def body():
        span = await burst_behind_cut(dut, layers=4, group=4, soft=True)
        assert span <= qr_paced(4), f"the burst took {span} cycles to arrive"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cap1_burst(dut):
    """Densest rank-1 burst for rotation: 32 rank-1 QPSK REs at group 12 with AVG = CAP = 1 arrive in about 33
    cycles, 13 beats for every 12 REs, against one RE every 2 cycles in rotation."""
    async def body():
        span = await burst_behind_cut(dut, layers=1, group=12)
        assert span <= 36, f"the burst took {span} cycles to arrive"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_latency_cap1_burst_group4(dut):
    """Densest rank-1 burst for QR: rank-1 QPSK REs at group 4 with AVG = CAP = 1. A group takes 5 beats against
    the 16 cycles of its QR, and the output-pacing bucket never binds on 2-byte REs, so the burst is limited by
    the first RE of each group, which waits until QR has taken the group ahead."""
    async def body():
        span = await burst_behind_cut(dut, layers=1, group=4)
        assert span <= qr_paced(4), f"the burst took {span} cycles to arrive"
    await bounded(dut, body(), 60_000)


# HARD REs BEHIND A SOFT GROUP
SOFT_HEAD_DRAIN = 400  # idle cycles after the second soft group, in which the first two groups leave


async def watch_paths(env, taken, missing):
    """Records every cycle in which rotation takes a look-ahead path and every cycle in which it wants one that the
    look-ahead unit does not offer yet."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        if int(dut.rotate_la_ready.value):
            (taken if int(dut.la_rotate_valid.value) else missing).append(now())


@cocotb.test()
async def test_latency_cap1_behind_soft_group(dut):
    """Hard cap-1 REs behind a soft group that waits for its look-ahead path. A soft rank-2 QPSK group of 4 in
    minimum-residual order with AVG = CAP = 2 and its a priori bytes in first has its pilot at cycle 0, and a hard
    rank-1 QPSK allocation at group 12 with cap 1 follows at the input rate that the admission rules allow, its
    two pilots at about cycles 5 and 18. The soft RE's path comes after rotation wants it, and rotation holds
    every hard RE behind it. The 4 soft and 24 hard REs hold 64 LLR bytes, the byte limit of cap 1. The soft
    allocation is one PRB, so its first two groups are sent 400 cycles ahead and leave before the third. Sinks are
    always ready, and every RE is held to 4 C + 200 cycles of its later last beat."""
    async def body():
        # No port shows the path hand-over, so the test reads the two nets of hsd_top between the look-ahead unit
        # and rotation.
        assert has_port(dut, "la_rotate_valid") and has_port(dut, "rotate_la_ready"), \
            "hsd_top has no nets la_rotate_valid and rotate_la_ready, so the path hand-over cannot be seen"
        env = Env(dut)
        await env.start()
        samples = {}
        taken, missing = [], []
        env.spawn(watch_ports(env, samples))
        env.spawn(watch_paths(env, taken, missing))
        soft = smallest_cap(env, 1, layers=2, group=4, soft=True, nprb=1)
        rank1_cap1 = smallest_cap(env, 2, layers=1, group=12, nprb=2)
        await env.submit(soft)
        await env.submit(rank1_cap1)
        await env.send_apr(soft)
        head = list(range(2 * soft.desc.group, soft.desc.num_re))
        await env.send(soft, pause_after={2 * (soft.desc.layers + soft.desc.group) - 1: SOFT_HEAD_DRAIN})
        await env.send(rank1_cap1)
        await env.drain()
        env.sb.check_all()

        # Shape of the case
        pilot = soft.rx_cycle[head[0]]
        group = rank1_cap1.desc.group
        pilots = [rank1_cap1.rx_cycle[index] - pilot for index in (0, group)]
        head_bytes = head[0] * soft.desc.re_bytes
        ahead_left = soft.llr_cycles[head_bytes - 1] - pilot
        head_leaves = soft.llr_cycles[head_bytes] - pilot
        last_hard = max(rank1_cap1.rx_cycle.values()) - pilot
        late_apr = [index for index in range(soft.desc.num_re) if soft.apr_settle[index] >= soft.rx_cycle[index]]
        complete = len(taken) == soft.desc.num_re
        head_taken = taken[head[0]:] if complete else []
        ahead_taken = taken[head[0] - 1] if complete else None
        first_wait = [cycle - pilot for cycle in missing if complete and ahead_taken < cycle < head_taken[0]]
        group_wait = [cycle for cycle in missing if complete and ahead_taken < cycle]
        queued = [index for index in range(rank1_cap1.desc.num_re)
                  if complete and rank1_cap1.rx_cycle[index] < head_taken[0]]
        held_back = sum(sample.offered and not sample.taken for cycle, sample in samples.items()
                        if rank1_cap1.first_cycle <= cycle <= pilot + last_hard)
        stalled = sum(sample.stalled for sample in samples.values())
        env.log.info(f"soft pilot at cycle 0, hard pilots at {pilots}, last hard RE at {last_hard}, "
                     f"{held_back} cycles with a hard received vector held back; first two soft groups out by "
                     f"{ahead_left}, soft group out from {head_leaves}; {len(taken)} paths taken, the soft group's "
                     f"at {[cycle - pilot for cycle in head_taken]}, its first RE waited {len(first_wait)} cycles "
                     f"for its path from {first_wait[:1]} and the group {len(group_wait)}; {len(queued)} hard REs "
                     f"in before the first path came")
        log_latency(env, soft, "soft group ahead", head)
        log_latency(env, rank1_cap1, "cap-1 allocation")
        log_latency(env, rank1_cap1, "second cap-1 group", list(range(group, 2 * group)))
        log_latency(env, rank1_cap1, "last RE of the second cap-1 group", [2 * group - 1])
        env.finish()

        assert not late_apr, f"a priori bytes of REs {late_apr} came in after their received vectors"
        assert ahead_left < 0, "the first two soft groups had not left when the third came"
        assert len(taken) == soft.desc.num_re, f"rotation took {len(taken)} paths, {soft.desc.num_re} expected"
        assert first_wait, "the soft group's path was there before rotation wanted it"
        assert pilots[0] <= 6 and pilots[1] <= 20, f"hard pilots at {pilots} cycles after the soft pilot"
        assert last_hard < head_leaves, "hard REs arrived after the soft group began to leave, below 64 bytes"
        assert len(queued) == rank1_cap1.desc.num_re, \
            f"only {len(queued)} hard REs were in before the soft group's path, so few waited behind it"
        assert stalled == 0, f"an output stalled in {stalled} cycles"
        check_timed(env, [soft, rank1_cap1])
    await bounded(dut, body(), 20_000)


# PARTIAL BEAT HOLD
SPARSE_FIRST = 100  # cycles from the pilot to RE 1, which then reaches egress inside the pilot's hold
SPARSE_STEP = 15  # cycles between later REs, one less than the hold


def sparse_cap1(env, number, group):
    """One PRB of rank-1 QPSK REs in minimum-residual order with AVG = CAP = 1, so eight REs fill an LLR beat."""
    desc = Desc(nprb=1, nsym=1, layers=1, qm=2, group=group, order=2, radius=4, frac=3, clip=127, avg=1, cap=1,
                alloc_num=number)
    return env.make(desc, snr_db=10)


def sparse_plan(alloc):
    """Planned cycle of every beat from the pilot, RE 0 at 0, RE 1 at SPARSE_FIRST and each later RE SPARSE_STEP
    after the one before. The channel columns of a group go back to back right before its first RE."""
    targets = [0] + [SPARSE_FIRST + SPARSE_STEP * (index - 1) for index in range(1, alloc.desc.num_re)]
    plan = [None] * len(alloc.beats)
    columns = 0
    for position in reversed(range(len(alloc.beats))):
        beat = alloc.beats[position]
        if beat.re >= 0:
            plan[position] = targets[beat.re]
            columns = 0
            following = plan[position]
        else:
            columns += 1
            plan[position] = following - columns
    return plan


async def sparse_hold(dut, group):
    """Sends the REs of sparse_cap1 at the planned cycles with the sinks always ready. Each RE joins the pilot's
    partial LLR beat within 16 cycles of the one before, so RE 0 stays within 4 C + 200 cycles only when the hold
    counts from the beat's first byte. The scoreboard checks every RE against the model and its bound."""
    env = Env(dut)
    await env.start()
    samples = {}
    env.spawn(watch_ports(env, samples))
    alloc = sparse_cap1(env, 1, group)
    plan = sparse_plan(alloc)
    pauses = {position: later - earlier - 1 for position, (earlier, later) in enumerate(zip(plan, plan[1:]))
              if later - earlier > 1}
    await env.submit(alloc)
    await env.send(alloc, pause_after=pauses)
    await env.drain()

    # Stimulus as planned
    pilot = alloc.rx_cycle[0]
    seen = [cycle - pilot for cycle in alloc.beat_cycles]
    assert seen == plan, f"beats taken at {seen} cycles from the pilot, planned {plan}"

    # Timing of every RE
    desc = alloc.desc
    latencies = [alloc.llr_cycles[(index + 1) * desc.re_bytes - 1] - alloc.rx_cycle[index]
                 for index in range(desc.num_re)]
    first_beat = next(beat for beat in env.llr.beats if beat[4] == alloc.tag)
    joined = bin(first_beat[2]).count("1") // desc.re_bytes
    stalled = sum(sample.stalled for sample in samples.values())
    env.log.info(f"group {group}: pilot's LLR beat left at p + {first_beat[0] - pilot} with "
                 f"{joined} REs, bound p + {bound(desc)}; latencies {latencies}")
    env.finish()

    assert joined >= 2, "no RE joined the pilot's partial beat, so its hold never met an append"
    assert stalled == 0, f"an output stalled in {stalled} cycles"
    check_timed(env, [alloc])


@cocotb.test()
async def test_latency_partial_hold(dut):
    """Rank-1 QPSK REs at group 12 with cap 1, whose pilot is followed by RE 1 after 100 cycles and by REs 2 to 11
    every 15 cycles, so the pilot's partial beat gains an RE within every hold of 16 cycles."""
    await bounded(dut, sparse_hold(dut, 12), 20_000)


@cocotb.test()
async def test_latency_partial_hold_group4(dut):
    """The same timing at group 4, where the channel column of each later group comes in the cycle before its
    first RE, so RE 4 is the pilot of the next group and reaches egress long after RE 3."""
    await bounded(dut, sparse_hold(dut, 4), 20_000)
