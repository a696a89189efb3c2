from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import hsd_model as model
from hsd_env import (ERR_MISORDER, ERR_SHORT, REG_ERR, REG_POOL_MAX, ROB_SLOTS, Beat, Desc, Env, Source, apply_view,
                     bounded, detect, env_int, hard_bits, now, partial_flush, set_arrivals, zero_diagonal_case)
from hsd_measure import CYCLES_PER_RE_TARGET

FINISH_BY_MARGIN = 120  # cycles past 4 C' in the finish-by time


def scrambled(env, indices):
    def re_fn(index, re_rec):
        return env.source.scramble(re_rec) if index in indices else re_rec
    return re_fn


def latencies(alloc):
    ends = alloc.llr_cycles[alloc.desc.re_bytes - 1::alloc.desc.re_bytes]
    return [ends[index] - alloc.rx_cycle[index] for index in range(len(ends))]


def leave_cycle(alloc, index):
    return alloc.llr_cycles[(index + 1) * alloc.desc.re_bytes - 1]


def slot_waits(alloc):
    """REs taken while the RE one reorder depth ahead, whose slot they reuse, had not left, so each waited for its
    slot before dispatch."""
    return [index for index in range(ROB_SLOTS, alloc.desc.num_re)
            if alloc.rx_cycle[index] < leave_cycle(alloc, index - ROB_SLOTS)]


LOADED_GAP = 120  # cycles from the cap-512 allocation's last beat to the next flagged beat


def early_cuts(alloc):
    """REs cut before their own finish-by time, which only the lower cap of a later allocation does."""
    own = 4 * alloc.desc.cap + FINISH_BY_MARGIN
    return [index for index, stat in enumerate(alloc.stat)
            if stat["cut"] and leave_cycle(alloc, index) < alloc.rx_cycle[index] + own]


@cocotb.test()
async def test_dr1_pool_ceiling(dut):
    """DR1: easy REs at 30 dB must not bank credit in live grants that a 10 dB allocation then spends."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_REVIEW_PRB", 4, 26)
        easy = env.make(Desc(nprb=nprb, nsym=2, layers=4, qm=8, avg=64, cap=512, alloc_num=1), snr_db=30)
        hard = env.make(Desc(nprb=nprb, nsym=2, layers=4, qm=8, avg=64, cap=512, alloc_num=2), snr_db=10)
        env.spawn(env.pool_watch(64))
        await env.run([easy, hard])
        env.finish()
        worst = max(latencies(hard))
        hard_start = min(hard.rx_cycle.values())
        lent_during_hard = [lent for cycle, _, lent in env.pool_reads if cycle >= hard_start]
        raised = [sum(stat["grant"] > alloc.desc.avg for stat in alloc.stat) for alloc in (easy, hard)]
        dut._log.info(f"10 dB allocation: worst latency {worst} cycles against {4 * 512 + 200}, "
                      f"{len(env.pool_reads)} pool reads, B up to {max(lent_during_hard, default=0)} while it ran, "
                      f"grants above AVG {raised[0]} at 30 dB and {raised[1]} at 10 dB")
        assert len(env.pool_reads) > 10
        assert max(lent_during_hard, default=0) > 0, "no nodes were lent while the 10 dB allocation ran"
        assert raised[1], "no RE of the 10 dB allocation drew on the pool"
    await bounded(dut, body(), 400_000)


async def hard_head(dut, snr_db, group, layers, qm, nprb):
    """A scrambled first RE that draws its grant up to the cap, and easy REs behind it. The reorder buffer must fill
    while the first RE holds slot 0, so that RE 512 waits for that slot."""
    env = Env(dut)
    await env.start()
    desc = Desc(nprb=nprb, layers=layers, qm=qm, group=group, avg=64, cap=512, alloc_num=3)
    alloc = env.make(desc, snr_db=snr_db, re_fn=scrambled(env, {0}))
    await env.run([alloc])
    env.finish()
    head = alloc.stat[0]
    waits = slot_waits(alloc)
    filled = sum(cycle < leave_cycle(alloc, 0) for cycle in alloc.rx_cycle.values())
    dut._log.info(f"hard RE: {head['nodes']} nodes of grant {head['grant']}, worst latency "
                  f"{max(latencies(alloc))} cycles against {4 * desc.cap + 200}; {filled} REs taken before it left, "
                  f"{len(waits)} REs waited for their reorder slot")
    assert head["grant"] == desc.cap, f"the first RE got grant {head['grant']}, not the cap"
    assert filled > ROB_SLOTS, f"only {filled} REs were taken while the first RE held slot 0"
    assert ROB_SLOTS in waits, "RE 512 did not wait for the slot of the first RE"
    assert env.sb.latency_checked == desc.num_re
    return alloc


@cocotb.test()
async def test_dr2_slot_wait(dut):
    """DR2: a hard RE with grant 512 holds slot 0 while easy REs fill the reorder buffer."""
    # At 20 dB the easy REs ask for top-ups too, and the first RE ends with a grant near 130 before the buffer fills
    await bounded(dut, hard_head(dut, 30, 4, 4, 8, env_int("HSD_REVIEW_BIG_PRB", 48, 60)), 400_000)


@cocotb.test()
async def test_dr13_fast_admission(dut):
    """DR13: at 30 dB with group size 12 and the source always valid, easy REs arrive faster than line rate."""
    async def body():
        alloc = await hard_head(dut, 30, 12, 4, 8, env_int("HSD_REVIEW_BIG_PRB", 48, 60))
        arrivals = sorted(alloc.rx_cycle.values())
        spacing = (arrivals[ROB_SLOTS - 1] - arrivals[0]) / (ROB_SLOTS - 1)
        dut._log.info(f"the first {ROB_SLOTS} REs arrived {spacing:.2f} cycles apart on average")
        assert spacing < CYCLES_PER_RE_TARGET, f"the first REs arrived {spacing:.2f} cycles apart, not above line rate"
    await bounded(dut, body(), 400_000)


async def cap_drop(dut, low_cap, group):
    env = Env(dut)
    await env.start()
    first = env.make(Desc(nprb=1, layers=4, qm=8, avg=64, cap=512, alloc_num=4), snr_db=10,
                     re_fn=scrambled(env, set(range(0, 12, 3))))
    second = env.make(Desc(nprb=2, layers=4, qm=4, group=group, avg=low_cap, cap=low_cap, alloc_num=5),
                      snr_db=15)
    # The second allocation starts once the cap-512 REs are searching, because REs still waiting for their load
    # take the lower cap in their trim and end on their grant, not cut.
    await env.run([first, second], gap_cycles=LOADED_GAP)
    env.finish()
    lead = latencies(second)[:4]
    cut = early_cuts(first)
    dut._log.info(f"cap {low_cap} after cap 512: first REs leave after {lead} cycles, "
                  f"bound {4 * low_cap + 200}; cap-512 REs {cut} cut before their own finish-by time")
    assert cut, f"the cap-{low_cap} broadcast cut no RE of the cap-512 allocation"
    assert env.sb.latency_checked == first.desc.num_re + second.desc.num_re
    return env


@cocotb.test()
async def test_dr3_cap_broadcast(dut):
    """DR3: a cap-8 allocation right behind a cap-512 one keeps its own bound of 232 cycles."""
    await bounded(dut, cap_drop(dut, 8, 4), 200_000)


@cocotb.test()
async def test_lower_cap_after_cap512(dut):
    """Second review: a cap-32 allocation at group size 12 behind a cap-512 one."""
    await bounded(dut, cap_drop(dut, 32, 12), 200_000)


@cocotb.test()
async def test_dr4_clip_radius_exponent(dut):
    """DR4: a channel 16 times smaller has a larger group exponent and must give the same LLR spread."""
    async def body():
        env = Env(dut)
        await env.start()
        small = Source(env.seed + 2)
        small.RMS_TARGET = Source.RMS_TARGET / 16
        desc = dict(nprb=2, layers=4, qm=6, radius=1, clip=32, frac=1, avg=64, cap=256)
        normal = env.make(Desc(alloc_num=6, **desc), snr_db=12)
        scaled = small.make(Desc(alloc_num=7, **desc), 12.0)
        shifts = {model.qr_group(re.H, 4, 0).sh for re in scaled.res}
        dut._log.info(f"group exponents of the small channel: {sorted(shifts)}")
        assert min(shifts) >= 4
        await env.run([normal, scaled])
        env.finish()

        def inner(alloc):
            return sum(0 < abs(value) < alloc.desc.clip for value in alloc.llr) / len(alloc.llr)
        dut._log.info(f"LLRs below the clip level: {inner(normal):.2f} normal, {inner(scaled):.2f} scaled")
        assert inner(scaled) >= 0.5 * inner(normal), "the small channel's LLRs collapsed to the clip level"
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_dr8_near_tie(dut):
    """DR8: a noise variance far above the real noise makes most LLRs round to zero; they must leave as one
    step with the ML sign."""
    async def body():
        env = Env(dut)
        await env.start()

        def loud(index, re_rec):
            re_rec.nv = 0xF000 | (0x800 + index)
            return re_rec
        allocs = [env.make(Desc(nprb=2, layers=4, qm=4, frac=0, avg=64, cap=256, alloc_num=8), snr_db=20,
                           re_fn=loud),
                  env.make(Desc(nprb=1, layers=2, qm=8, frac=0, unlimited=True, radius=0, alloc_num=9),
                           snr_db=25, re_fn=loud)]
        await env.run(allocs)
        env.finish()
        for alloc in allocs:
            ones = sum(abs(value) == 1 for value in alloc.llr)
            zeros = sum(value == 0 for value in alloc.llr)
            dut._log.info(f"allocation {alloc.tag}: {ones} LLRs of one step, {zeros} zero")
            assert ones > len(alloc.llr) // 4, "the case made too few near-tie LLRs"
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_dr9_budget_above_supply(dut):
    """DR9: A = C = 128 at 10 dB asks for more turns than the engines supply; latency still holds."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_REVIEW_PRB", 4, 26)
        alloc = env.make(Desc(nprb=nprb, nsym=2, layers=4, qm=8, avg=128, cap=128, alloc_num=10), snr_db=10)
        env.spawn(env.pool_watch(128))
        await env.run([alloc])
        env.finish()
        cut = sum(stat["cut"] for stat in alloc.stat)
        trimmed = sum(stat["grant"] < 128 for stat in alloc.stat)
        dut._log.info(f"{cut} REs cut, {trimmed} grants trimmed, worst latency {max(latencies(alloc))} "
                      f"against {4 * 128 + 200}")
        assert cut + trimmed, "no RE was trimmed or cut, so the engines kept up with the budget"
        assert env.sb.latency_checked == alloc.desc.num_re
    await bounded(dut, body(), 400_000)


@cocotb.test()
async def test_dr10_settings_per_descriptor(dut):
    """DR10: fraction bits and status enable change between allocations in flight, and POOL_MAX is refused
    while busy."""
    async def body():
        env = Env(dut)
        await env.start()
        plan = [(0, True), (3, False), (1, True), (2, False), (3, True)]
        allocs = [env.make(Desc(nprb=2, layers=4, qm=6, frac=frac, stat_en=stat, clip=100, avg=64, cap=256,
                                alloc_num=20 + index), snr_db=14)
                  for index, (frac, stat) in enumerate(plan)]
        task = env.spawn(env.run(allocs, drain=False))
        await ClockCycles(dut.clk, 400)
        await env.apb.write(REG_POOL_MAX, 2048, expect_error=True)
        await task
        await env.drain()
        env.finish()
        assert await env.apb.read(REG_POOL_MAX) == 1024
        overlaps = [later.first_cycle < earlier.llr_cycles[-1] for earlier, later in zip(allocs, allocs[1:])]
        assert all(overlaps), f"allocations did not overlap in flight: {overlaps}"
        status_beats = sum(len(alloc.stat) for alloc in allocs if alloc.desc.stat_en)
        assert len(env.stat.beats) == status_beats, \
            f"{len(env.stat.beats)} status beats, {status_beats} expected"
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_pool_borrowing_hard_res(dut):
    """Second review: 5% hard REs borrow from the pool. Reports the BER against unlimited search."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_REVIEW_PRB", 4, 26)
        desc = Desc(nprb=nprb, nsym=2, layers=4, qm=6, avg=64, cap=512, alloc_num=30)
        hard = set(range(7, desc.num_re, 20))
        alloc = env.make(desc, snr_db=22,
                         re_fn=lambda index, re: env.source.renoise(desc, re, 6) if index in hard else re)
        env.spawn(env.pool_watch(100))
        await env.run([alloc])
        env.finish()
        lenders = [index for index, stat in enumerate(alloc.stat) if stat["grant"] > desc.avg]
        borrowed = [index for index in hard if alloc.stat[index]["grant"] > desc.avg]
        exhausted = [index for index in hard if alloc.stat[index]["exh"]]
        assert borrowed, "no hard RE got a top-up past its average budget"

        errors_budget = errors_unlimited = 0
        for index, re in enumerate(alloc.res):
            llr = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
            errors_budget += sum(a != b for a, b in zip(hard_bits(llr), re.bits))
            det = model.detect(re.H, re.y, re.nv, replace(desc, unlimited=True).config(), node_limit=None)
            errors_unlimited += sum(a != b for a, b in zip(hard_bits(det.llr), re.bits))
        bits = desc.num_re * desc.re_bytes
        dut._log.info(f"{len(lenders)} REs borrowed, {len(borrowed)} of them hard; {len(exhausted)} of "
                      f"{len(hard)} hard REs exhausted their grant; BER {errors_budget / bits:.2e} "
                      f"budgeted, {errors_unlimited / bits:.2e} unlimited")
    await bounded(dut, body(), 400_000)


@cocotb.test()
async def test_lost_and_surplus_beat(dut):
    """Second review: a lost received vector and a surplus one, each followed by a clean allocation."""
    async def body():
        env = Env(dut)
        await env.start()
        await env.apb.write(0x010, ERR_MISORDER)
        lost = env.make(Desc(nprb=1, nsym=2, layers=2, qm=4, avg=16, cap=64, alloc_num=40), snr_db=20)
        surplus = env.make(Desc(nprb=1, nsym=2, layers=3, qm=4, avg=16, cap=64, alloc_num=41), snr_db=20)
        clean = env.make(Desc(nprb=1, layers=4, qm=4, avg=32, cap=64, alloc_num=42), snr_db=20)
        victim = next(position for position, beat in enumerate(lost.beats) if beat.re == 5)
        del lost.beats[victim]
        extra = next(position for position, beat in enumerate(surplus.beats) if beat.re == 16)
        surplus.beats.insert(extra, surplus.beats[extra])
        allocs = [lost, surplus, clean]
        view = apply_view(allocs, lost.beats + surplus.beats + clean.beats)
        assert all(view.started) and view.dropped > 0
        for alloc in allocs:
            dut._log.info(f"allocation {alloc.desc.alloc_num}: REs {sorted(alloc.erased)} expected erased")
        assert lost.erased and surplus.erased and not clean.erased
        await env.run(allocs)
        set_arrivals(allocs, view, [cycle for alloc in allocs for cycle in alloc.beat_cycles])
        env.finish()
        assert await env.apb.read(REG_ERR) & ERR_MISORDER
        assert int(dut.irq.value) == 1
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_long_stall_then_search(dut):
    """Second review: REs waiting through a long sink stall are searched normally afterwards, never cut."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_latency = False

        # Two PRBs more than the reorder buffer holds, so the last REs wait for a slot through the stall
        desc = Desc(nprb=ROB_SLOTS // 12 + 2, layers=4, qm=6, avg=64, cap=256, alloc_num=50)
        alloc = env.make(desc, snr_db=15)
        env.llr.set_ready(hold=True)
        env.stat.set_ready(hold=True)
        await env.submit(alloc)
        sender = env.spawn(env.send(alloc))
        await ClockCycles(dut.clk, 6000)
        release = now()
        env.llr.set_ready()
        env.stat.set_ready()
        await sender
        await env.drain()
        env.finish()
        finish_by = 4 * desc.cap + FINISH_BY_MARGIN
        waited = [index for index in slot_waits(alloc) if alloc.rx_cycle[index] + finish_by < release]
        trimmed = [index for index in waited if alloc.stat[index]["grant"] < desc.avg]
        dut._log.info(f"{len(waited)} REs waited for a reorder slot from more than {finish_by} cycles before the "
                      f"release, {len(trimmed)} of them trimmed")
        assert waited, "no RE waited before dispatch through the stall past its finish-by time in cycles"
        cut = [index for index, stat in enumerate(alloc.stat) if stat["cut"]]
        assert not cut, f"REs {cut[:8]} were cut after the stall"
        assert not trimmed, f"REs {trimmed[:8]} that waited through the stall were dispatched with a trimmed grant"
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_zero_diag_nonzero_llrs(dut):
    """Second review: a zero-diagonal layer is searched and gives nonzero LLRs."""
    await bounded(dut, zero_diagonal_case(dut, 0), 300_000)


@cocotb.test()
async def test_partial_beat_inside_allocation(dut):
    """Second review: a partial beat flushed in the middle of an allocation, with tlast only at its end."""
    desc = Desc(nprb=1, nsym=2, layers=1, qm=2, group=4)
    per_group = desc.layers + desc.group

    # After the second group of symbol 1, 40 bytes have been sent: two full beats and a partial one
    env = await bounded(dut, partial_flush(dut, 5 * per_group - 1), 100_000)
    lasts = [beat for beat in env.llr.beats if beat[3]]
    assert len(lasts) == 2, f"{len(lasts)} beats with tlast for two allocations"


@cocotb.test()
async def test_dr5_first_leaf_anchor(dut):
    """DR5: the first leaf is the first Babai point and sets no radius, so an RE that ends after one leaf (grant
    L, or a single layer) leaves every LLR as fixed clipping would under every adaptive radius code."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_REVIEW_DR5_PRB", 1, 4)
        bases = [
            env.make(Desc(nprb=nprb, layers=4, qm=6, avg=4, cap=4, clip=90, frac=3, alloc_num=130), snr_db=12),
            env.make(Desc(nprb=nprb, layers=2, qm=4, group=6, avg=2, cap=2, clip=127, frac=3, alloc_num=131),
                     snr_db=8),
            env.make(Desc(nprb=nprb, layers=1, qm=8, group=12, unlimited=True, clip=70, frac=2, alloc_num=132),
                     snr_db=15),
            env.make(Desc(nprb=nprb, layers=1, qm=4, avg=8, cap=16, clip=127, frac=3, alloc_num=133), snr_db=4),
        ]
        runs = []
        for base_index, base in enumerate(bases):
            runs.append([base] + [base.clone(radius=radius, alloc_num=140 + 8 * base_index + radius)
                                  for radius in range(2, 8)])
        await env.run([alloc for group in runs for alloc in group])
        env.finish()

        inner = 0
        for group in runs:
            fixed = group[0]
            desc = fixed.desc
            for index in range(desc.num_re):
                fixed_llr = fixed.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
                single = detect(replace(desc, radius=1), fixed.used[index], fixed.pilot(index),
                                None if desc.unlimited else desc.layers)
                assert single.res.nodes == desc.layers, f"the model took {single.res.nodes} nodes"
                inner += sum(0 < abs(value) < desc.clip for value in single.llr)
                for alloc in group[1:]:
                    seen = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
                    assert seen == single.llr, \
                        f"radius {alloc.desc.radius}, {desc.layers} layers, RE {index}: LLRs {seen}, " \
                        f"fixed clipping gives {single.llr}"
                    if alloc.desc.stat_en:
                        assert alloc.stat[index]["nodes"] == desc.layers
                assert fixed_llr == single.llr, f"radius 1, {desc.layers} layers, RE {index}: LLRs {fixed_llr}"
        dut._log.info(f"{inner} single-leaf LLRs below the clip level")
        assert inner > 0, "every single-leaf LLR was at the clip level, the case covers nothing"
    await bounded(dut, body(), 300_000)


def erase_after_columns(alloc, how):
    """In every symbol, the first group's columns arrive and its received vectors never do. How the symbol
    ends: "short" puts tlast on the last column, "misorder" sends a beat of kind 5, and "flag" leaves it to the
    next allocation's flagged beat."""
    desc = alloc.desc
    beats = []
    for sym in range(desc.nsym):
        first = sym * (desc.re_per_sym // desc.group) * (desc.layers + desc.group)
        columns = [replace(beat) for beat in alloc.beats[first:first + desc.layers]]
        if how == "short":
            columns[-1].last = 1
            beats += columns
        elif how == "misorder":
            beats += columns + [Beat(columns[0].data, 5 | sym << 3, 0)]
        else:
            beats += columns
    alloc.beats = beats


async def count_rstore(env, counts):
    """Counts R store entries written by QR and freed by the dispatcher, read by hierarchy because no port shows
    them."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        counts["written"] += int(dut.qr_rstore_valid.value) & int(dut.rstore_qr_ready.value)
        counts["freed"] += int(dut.dispatch_rstore_release.value)


@cocotb.test()
async def test_dr6_erased_groups_free_entries(dut):
    """DR6: more than 16 groups whose columns arrived are erased by the input error path, through a short
    symbol, a misordered beat and a flagged beat, then full traffic flows and every RE leaves. Every group must
    take an R store entry and free it, which is counted by hierarchy."""
    async def body():
        env = Env(dut)
        await env.start()
        shorts = env.make(Desc(nprb=1, nsym=10, layers=4, qm=4, group=12, avg=32, cap=64, alloc_num=160), snr_db=15)
        erase_after_columns(shorts, "short")
        misorders = env.make(Desc(nprb=1, nsym=6, layers=2, qm=6, group=12, avg=16, cap=64, alloc_num=161),
                             snr_db=15)
        erase_after_columns(misorders, "misorder")
        closed = [env.make(Desc(nprb=1, layers=3, qm=2, group=4, avg=16, cap=32, alloc_num=162 + index), snr_db=15)
                  for index in range(4)]
        for alloc in closed:
            erase_after_columns(alloc, "flag")
        normal = [env.make(Desc(nprb=6, layers=4, qm=6, group=4, avg=64, cap=256, alloc_num=170), snr_db=18),
                  env.make(Desc(nprb=4, nsym=2, layers=2, qm=8, group=6, avg=32, cap=128, alloc_num=171), snr_db=20)]
        allocs = [shorts, misorders] + closed + normal
        view = apply_view(allocs, [beat for alloc in allocs for beat in alloc.beats])
        erased_groups = shorts.desc.nsym + misorders.desc.nsym + len(closed)
        assert view.short == shorts.desc.nsym and view.closed == len(closed) + 1
        assert all(all(item is None for item in alloc.used) for alloc in allocs[:-2])
        assert not normal[0].erased and not normal[1].erased
        dut._log.info(f"{erased_groups} groups erased after their columns arrived, then "
                      f"{sum(a.desc.num_re // a.desc.group for a in normal)} groups of normal traffic")
        assert erased_groups > 16
        counts = dict(written=0, freed=0)
        env.spawn(count_rstore(env, counts))
        await env.run(allocs)
        env.finish()
        groups = erased_groups + sum(alloc.desc.num_re // alloc.desc.group for alloc in normal)
        dut._log.info(f"R store entries: {counts['written']} written, {counts['freed']} freed, {groups} groups sent")
        assert counts["written"] == counts["freed"] == groups, \
            f"R store entries {counts}, {groups} groups with their columns"
        err = await env.apb.read(REG_ERR)
        assert err & ERR_SHORT and err & ERR_MISORDER, f"ERR 0x{err:02x}"
    await bounded(dut, body(), 300_000)
