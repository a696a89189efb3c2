import random
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles

from hsd_env import (ERR_MISORDER, ERR_NOTLAST, ERR_POOLWR, ERR_QFULL, ERR_SHORT, POOL_MAX_RESET, QUEUE_DEPTH,
                     REG_CTRL, REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3, REG_ERR, REG_ERR_COUNT, REG_POOL,
                     REG_POOL_MAX, REG_PUSH, REG_RE_COUNT, REG_STATUS, Alloc, Desc, Env, apply_view, bounded,
                     env_int, set_arrivals, twin_columns, zero_y)

MODULATIONS = (2, 4, 6, 8)
GROUPS = (4, 6, 12)


def soak_res():
    return env_int("HSD_SOAK_RES", 1000, 10000)


# RANDOM TRAFFIC
def random_desc(rng, number, max_prb=2, unlimited_share=0.1, long_share=0.3):
    layers = rng.randint(1, 4)
    qm = rng.choice(MODULATIONS)
    nprb = rng.randint(1, max_prb)
    cap = rng.choice((rng.randint(layers, 16), rng.randint(17, 128), rng.randint(129, 512), 512))
    avg = rng.choice((layers, cap, min(cap, 64), rng.randint(layers, cap)))

    # Unlimited only where the tree is small enough to finish in simulation
    small_tree = qm ** layers <= 4096 and layers * qm <= 12
    unlimited = small_tree and rng.random() < unlimited_share
    nsym = rng.randint(3, 14) if nprb == 1 and rng.random() < long_share else rng.randint(1, 2)
    desc = Desc(nprb=nprb, first_prb=rng.randint(0, 273 - nprb), nsym=nsym, layers=layers, qm=qm,
                group=rng.choice(GROUPS), order=rng.randint(0, 2), radius=rng.randint(0, 7), unlimited=unlimited,
                stat_en=not unlimited or rng.random() < 0.5, frac=rng.randint(0, 3), avg=avg, cap=cap,
                clip=rng.choice((127, rng.randint(1, 127), rng.randint(1, 8))), alloc_num=number & 0xFF)
    snr = rng.uniform(18, 45) if unlimited else rng.uniform(-5, 45)
    return desc, snr


def channel_variant(rng, layers):
    """Twin or zero columns, a weak channel, or full-scale entries, for some groups."""
    choice = rng.random()
    if choice < 0.05 and layers > 1:
        return twin_columns
    if choice < 0.10:
        column = rng.randrange(layers)
        return lambda sym, group, H: tuple(tuple((0, 0) if l == column else H[a][l] for l in range(layers))
                                           for a in range(4))
    if choice < 0.15:
        shift = rng.choice((2, 4))
        return lambda sym, group, H: tuple(tuple((re >> shift, im >> shift) for re, im in row) for row in H)
    if choice < 0.20:
        full = (-32768, -32767, 32767)
        return lambda sym, group, H: tuple(tuple((rng.choice(full), rng.choice(full)) for _ in row) for row in H)
    return None


def re_variant(env, rng, share):
    """A zero, scrambled or full-scale received vector for some REs."""
    full = (-32768, 32767, 0)

    def re_fn(index, re_rec):
        if rng.random() < share:
            choice = rng.random()
            if choice < 0.3:
                return zero_y(index, re_rec)
            if choice < 0.6:
                re_rec.y = tuple((rng.choice(full), rng.choice(full)) for _ in range(4))
                return re_rec
            return env.source.scramble(re_rec)
        return re_rec
    return re_fn


def random_allocs(env, rng, res, first_number, **kwargs):
    allocs = []
    total = 0
    while total < res:
        desc, snr = random_desc(rng, first_number + len(allocs), **kwargs)
        share = rng.choice((0.0, 0.0, 0.0, 0.1, 0.5))
        allocs.append(env.make(desc, snr_db=snr, channel_fn=channel_variant(rng, desc.layers),
                               re_fn=re_variant(env, rng, share)))
        total += desc.num_re
    return allocs


class Traffic:
    """Pushes descriptors as soon as the queue may have room, retrying refused pushes, and streams the allocations
    behind them with random source gaps and pauses."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.refused = 0
        self.tasks = []

    async def push_until_taken(self, alloc):
        env = self.env
        while True:
            held = await env.queue_held()
            for offset, word in zip((REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3), alloc.desc.words()):
                await env.apb.write(offset, word)
            _, error = await env.apb._access(REG_PUSH, True, 1)
            if not error:
                env.sb.expect(alloc)
                return
            self.refused += 1
            assert held >= QUEUE_DEPTH, f"push refused with {held} queue entries held just before it"
            await ClockCycles(env.dut.clk, self.rng.randint(1, 300))

    async def pusher(self, allocs):
        for alloc in allocs:
            await self.push_until_taken(alloc)

    async def sender(self, allocs):
        env = self.env
        for alloc in allocs:
            while alloc.tag < 0:
                await ClockCycles(env.dut.clk, 8)
            positions = [position for position, beat in enumerate(alloc.beats[:-1]) if beat.re >= 0]
            pauses = {position: self.rng.choice((self.rng.randint(1, 20), self.rng.randint(17, 400)))
                      for position in self.rng.sample(positions, min(len(positions), self.rng.randint(0, 3)))}
            if not await env.driver.send(alloc.beats, alloc, pause_after=pauses):
                return
            if self.rng.random() < 0.2:
                await ClockCycles(env.dut.clk, self.rng.randint(1, 600))

    def start(self, allocs):
        self.tasks = [self.env.spawn(self.pusher(allocs)), self.env.spawn(self.sender(allocs))]

    async def join(self):
        for task in self.tasks:
            await task

    def cancel(self):
        for task in self.tasks:
            task.cancel()


async def pool_watch(env, rng):
    """Reads POOL every 7 to 300 cycles. read_pool fails on P + B above POOL_MAX."""
    while True:
        await ClockCycles(env.dut.clk, rng.randint(7, 300))
        await env.read_pool()


async def sink_stalls(env, sink, rng, long_share):
    """Random ready, short holds and holds of up to 6,000 cycles, which fill the reorder buffer."""
    while True:
        choice = rng.random()
        if choice < long_share:
            sink.set_ready(hold=True)
            await ClockCycles(env.dut.clk, rng.randint(600, 6000))
        elif choice < 0.5:
            sink.set_ready(hold=True)
            await ClockCycles(env.dut.clk, rng.randint(1, 60))
        else:
            sink.set_ready(p_ready=rng.choice((1.0, 0.9, 0.5, 0.1)))
            await ClockCycles(env.dut.clk, rng.randint(10, 800))


async def enable_toggle(env, rng):
    """Clears ENABLE for a while now and then, also in the middle of an allocation."""
    while True:
        await ClockCycles(env.dut.clk, rng.randint(200, 4000))
        await env.apb.write(REG_CTRL, 0)
        await ClockCycles(env.dut.clk, rng.randint(1, 500))
        await env.apb.write(REG_CTRL, 1)


def check_completed(env):
    """Checks the allocations that have left since the last call, so the counters can be compared more than once
    in a run."""
    sb = env.sb
    done = getattr(env, "soak_checked", 0)
    for alloc in sb.expected[done:]:
        sb.check_alloc(alloc)
    env.soak_checked = len(sb.expected)
    sb.checked = True


async def check_idle(env, err_events, err_bits, where):
    """The block must be idle with every lent node back, and every counter must match what left."""
    check_completed(env)
    status = await env.apb.read(REG_STATUS)
    assert status == 0, f"{where}: STATUS 0x{status:08x} with every allocation out"
    free, lent = await env.read_pool()
    counts = env.sb.counts
    floor = max(0, env.pool_max - (counts["overdraw"] - getattr(env, "overdraw_base", 0)))
    assert lent == 0 and floor <= free <= env.pool_max, \
        f"{where}: idle pool P {free}, B {lent}, expected P in [{floor}, {env.pool_max}] and B 0"
    wrong = await env.counter_mismatches(err_events, err_bits)
    assert not wrong, f"{where}: counters: " + "; ".join(wrong)


def endings(env):
    stats = [record.stat for record in env.sb.records if record.stat is not None]
    return {name: sum(stat[name] for stat in stats) for name in ("done", "exh", "capl", "cut", "tail", "eras")}


# TESTS
@cocotb.test()
async def test_soak_random_mix(dut):
    """Random layers, modulation, group, order, radius, F, clip, AVG and cap in one run, with the sinks always
    ready, so every budgeted RE must leave within its latency bound. Descriptors are pushed while the queue is full
    and refused pushes are retried."""
    async def body():
        env = Env(dut)
        rng = random.Random(env.seed + 101)
        await env.start(pool_max=rng.choice((512, 1024, rng.randint(512, 4095))))
        env.driver.p_gap = rng.choice((0.0, 0.1, 0.4))
        traffic = Traffic(env, rng)
        allocs = random_allocs(env, rng, soak_res(), rng.randint(0, 255), max_prb=1)
        watch = env.spawn(pool_watch(env, random.Random(rng.random())))
        traffic.start(allocs)
        await traffic.join()
        await env.drain()
        watch.cancel()
        dut._log.info(f"POOL_MAX {env.pool_max}, {len(allocs)} allocations, {traffic.refused} pushes refused on "
                      f"a full queue, {len(env.pool_reads)} pool reads")
        await check_idle(env, traffic.refused, ERR_QFULL if traffic.refused else 0, "end")
        env.finish()
        dut._log.info(f"endings {endings(env)}, {env.sb.latency_checked} REs within the latency bound")
        assert traffic.refused, "no push met a full queue"
    await bounded(dut, body(), 2_000_000)


@cocotb.test()
async def test_soak_sink_stalls(dut):
    """The same random traffic against independent stalls on both outputs, some long enough to fill the reorder
    buffer, then allocations without status while the status sink is held."""
    async def body():
        env = Env(dut)
        rng = random.Random(env.seed + 202)
        await env.start(pool_max=rng.choice((512, 1024, rng.randint(512, 4095))))
        env.sb.check_latency = False
        env.driver.p_gap = rng.choice((0.0, 0.2))
        traffic = Traffic(env, rng)
        allocs = random_allocs(env, rng, soak_res(), rng.randint(0, 255))
        watch = env.spawn(pool_watch(env, random.Random(rng.random())))
        stalls = [env.spawn(sink_stalls(env, sink, random.Random(rng.random()), long_share))
                  for sink, long_share in ((env.llr, 0.08), (env.stat, 0.05))]
        stalls.append(env.spawn(enable_toggle(env, random.Random(rng.random()))))
        traffic.start(allocs)
        await traffic.join()
        for task in stalls:
            task.cancel()
        await env.apb.write(REG_CTRL, 1)
        env.llr.set_ready()
        env.stat.set_ready()
        await env.drain()

        # No status wanted, status sink held
        env.stat.set_ready(hold=True)
        quiet = []
        for index in range(4):
            layers = rng.randint(1, 2)
            desc = Desc(nprb=rng.randint(1, 3), layers=layers, qm=rng.choice((2, 4)), group=rng.choice(GROUPS),
                        order=rng.randint(0, 2), radius=rng.randint(0, 7), unlimited=True, stat_en=False,
                        frac=rng.randint(0, 3), clip=rng.randint(1, 127), avg=layers, cap=layers,
                        alloc_num=(allocs[-1].desc.alloc_num + 1 + index) & 0xFF)
            quiet.append(env.make(desc, snr_db=rng.uniform(15, 30)))
        await env.run(quiet)
        env.stat.set_ready()
        watch.cancel()
        await check_idle(env, traffic.refused, ERR_QFULL if traffic.refused else 0, "end")
        env.finish()
        dut._log.info(f"{len(allocs) + len(quiet)} allocations, {traffic.refused} pushes refused, "
                      f"endings {endings(env)}")
    await bounded(dut, body(), 3_000_000)


@cocotb.test()
async def test_soak_idle_restart(dut):
    """Bursts of random traffic separated by long idle gaps. Between bursts the block must be idle, POOL_MAX takes
    a random value in range, a write while busy or out of range is refused, and ENABLE is sometimes cleared and
    set again."""
    async def body():
        env = Env(dut)
        await env.start()
        rng = random.Random(env.seed + 303)
        refused = 0
        err_bits = 0
        number = rng.randint(0, 255)
        bursts = 5
        for burst in range(bursts):
            # Idle gap, then a new ceiling
            await ClockCycles(dut.clk, rng.choice((rng.randint(1, 50), rng.randint(2000, 10000))))
            pool_max = rng.choice((512, 4095, rng.randint(512, 4095)))
            await env.apb.write(REG_POOL_MAX, pool_max)
            env.pool_max = pool_max
            env.overdraw_base = env.sb.counts["overdraw"]
            assert await env.apb.read(REG_POOL) == pool_max, f"burst {burst}: P is not POOL_MAX after the write"
            bad = rng.randint(0, 511) | rng.choice((0, rng.randint(1, 0xFFFFF) << 12))
            await env.apb.write(REG_POOL_MAX, bad, expect_error=True)
            refused += 1
            err_bits |= ERR_POOLWR
            if rng.random() < 0.5:
                await env.apb.write(REG_CTRL, 0)
                await ClockCycles(dut.clk, rng.randint(1, 100))
                await env.apb.write(REG_CTRL, 1)

            # Burst
            env.driver.p_gap = rng.choice((0.0, 0.3))
            traffic = Traffic(env, rng)
            allocs = random_allocs(env, rng, soak_res() // bursts, number)
            number += len(allocs)
            await traffic.push_until_taken(allocs[0])
            await env.apb.write(REG_POOL_MAX, pool_max, expect_error=True)
            refused += 1
            watch = env.spawn(pool_watch(env, random.Random(rng.random())))
            traffic.tasks = [env.spawn(traffic.pusher(allocs[1:])), env.spawn(traffic.sender(allocs))]
            await traffic.join()
            await env.drain()
            watch.cancel()
            refused += traffic.refused
            err_bits |= ERR_QFULL if traffic.refused else 0
            dut._log.info(f"burst {burst}: POOL_MAX {pool_max}, {len(allocs)} allocations, "
                          f"{traffic.refused} pushes refused")
            await check_idle(env, refused, err_bits, f"burst {burst}")
        env.finish()
        dut._log.info(f"endings {endings(env)}")
    await bounded(dut, body(), 3_000_000)


@cocotb.test()
async def test_soak_reset_mid_traffic(dut):
    """Resets at random points of random traffic, each followed by random traffic. What left before a reset is
    checked, nothing of it leaves after, and the counters count only what followed the last reset."""
    async def body():
        env = Env(dut)
        await env.start()
        rng = random.Random(env.seed + 404)
        segments = 4
        number = rng.randint(0, 255)
        for segment in range(segments):
            env.driver.p_gap = rng.choice((0.0, 0.3))
            for sink in (env.llr, env.stat):
                sink.set_ready(p_ready=rng.choice((1.0, 1.0, 0.5)))
            env.sb.check_latency = env.llr.p_ready >= 1.0 and env.stat.p_ready >= 1.0
            traffic = Traffic(env, rng)
            allocs = random_allocs(env, rng, soak_res() // segments, number)
            number += len(allocs)
            watch = env.spawn(pool_watch(env, random.Random(rng.random())))
            traffic.start(allocs)
            if segment == segments - 1:
                await traffic.join()
                await env.drain()
                watch.cancel()
                break

            # Reset once some REs have been taken
            taken = rng.randint(1, sum(a.desc.num_re for a in allocs))
            while sum(len(a.rx_cycle) for a in allocs) < taken and not all(t.done() for t in traffic.tasks):
                await ClockCycles(dut.clk, rng.randint(1, 40))
            watch.cancel()
            traffic.cancel()
            async with env.apb.lock:
                dut.psel.value = 0
                dut.penable.value = 0
                await env.reset(cycles=rng.randint(1, 20), release_wait=rng.randint(0, 3))
            left = len(env.sb.expected)
            dut._log.info(f"segment {segment}: reset after {sum(len(a.rx_cycle) for a in allocs)} REs taken, "
                          f"{left} allocations left whole before it")

            # An allocation cut between its last LLR and its last status beat never left whole
            env.sb.expected = [a for a in env.sb.expected if not a.desc.stat_en or hasattr(a, "stat")]
            env.sb.llr_done = env.sb.stat_done = len(env.sb.expected)
            check_completed(env)
            env.sb.expected, env.sb.llr_done, env.sb.stat_done, env.soak_checked = [], 0, 0, 0
            env.sb.counts = dict.fromkeys(env.sb.counts, 0)
            env.overdraw_base = 0
            for offset in (REG_STATUS, REG_ERR, REG_ERR_COUNT, REG_RE_COUNT):
                value = await env.apb.read(offset)
                assert value == 0, f"segment {segment}: register 0x{offset:03x} reads {value} after reset"
            assert await env.apb.read(REG_POOL) == POOL_MAX_RESET, "P is not POOL_MAX after reset"
            await ClockCycles(dut.clk, 300)
            assert not env.sb.expected and not env.sb.llr_bytes and not env.sb.stat_beats, \
                "output left after reset with nothing in flight"
            await env.apb.write(REG_CTRL, 1)
        env.llr.set_ready()
        env.stat.set_ready()
        await check_idle(env, traffic.refused, ERR_QFULL if traffic.refused else 0, "end")
        env.finish()
        dut._log.info(f"endings {endings(env)}")
    await bounded(dut, body(), 3_000_000)


# STREAM ERRORS
def corrupt(rng, alloc, later_numbers, batch_numbers):
    """Applies one random stream error to the allocation's beats and names it."""
    beats = alloc.beats
    position = rng.randrange(len(beats))
    kind = rng.choice(("drop", "duplicate", "early_tlast", "cut_symbol", "no_tlast", "kind", "symbol", "number",
                       "truncate", "swap"))
    if kind == "drop":
        del beats[position]
    elif kind == "duplicate":
        beats.insert(position, replace(beats[position]))
    elif kind in ("early_tlast", "cut_symbol"):
        ends = [index for index, beat in enumerate(beats) if beat.last]
        beats[position] = replace(beats[position], last=1)
        if kind == "cut_symbol":
            end = next(index for index in ends if index >= position)
            del beats[position + 1:end + 1]
    elif kind == "no_tlast":
        position = rng.choice([index for index, beat in enumerate(beats) if beat.last])
        beats[position] = replace(beats[position], last=0)
    elif kind == "kind":
        beats[position] = replace(beats[position], user=beats[position].user & ~7 | rng.randint(0, 7))
    elif kind == "symbol":
        beats[position] = replace(beats[position], user=beats[position].user ^ (rng.randint(1, 15) << 3))
    elif kind == "number":
        outside = [value for value in range(256) if value not in batch_numbers]
        number = rng.choice(later_numbers) if later_numbers and rng.random() < 0.5 else rng.choice(outside)
        beats[0] = replace(beats[0], user=beats[0].user & ~(0xFF << 8) | number << 8)
    elif kind == "truncate":
        del beats[position:]
    elif kind == "swap" and position + 1 < len(beats):
        beats[position], beats[position + 1] = beats[position + 1], beats[position]
    return kind


@cocotb.test()
async def test_soak_stream_errors(dut):
    """Batches of up to 16 random allocations, all pushed before their beats, in which random allocations carry a
    random stream error, each batch ending with a clean allocation and the run with a clean batch. Every RE leaves
    once, searched or erased, and ERR_COUNT and ERR follow the ingest rules. The sinks are always ready, so every
    searched RE must leave within 4 C + 200 cycles of the beat that ingest took for it."""
    async def body():
        env = Env(dut)
        await env.start()
        rng = random.Random(env.seed + 505)
        events = 0
        err_bits = 0
        number = 0
        batches = 4
        for batch in range(batches):
            allocs = random_allocs(env, rng, soak_res() // batches, number, max_prb=1, unlimited_share=0.0, long_share=0.0)
            allocs = allocs[:QUEUE_DEPTH]
            numbers = [(number + index) & 0xFF for index in range(len(allocs))]
            number += QUEUE_DEPTH

            # Errors in any but the last allocation; the last batch is clean
            applied = []
            if batch < batches - 1:
                for index in range(len(allocs) - 1):
                    if rng.random() < 0.7:
                        applied.append((index, corrupt(rng, allocs[index], numbers[index + 1:-1], numbers)))
            beats = [beat for alloc in allocs for beat in alloc.beats]
            view = apply_view(allocs, beats)
            assert all(started or skipped for started, skipped in zip(view.started, view.skipped)), \
                "a descriptor was left pending by the test's own stream"
            events += view.misorder_events + view.short + view.notlast
            err_bits |= ((ERR_MISORDER if view.misorder_events else 0) | (ERR_SHORT if view.short else 0)
                         | (ERR_NOTLAST if view.notlast else 0))

            for alloc in allocs:
                await env.submit(alloc)
            record = Alloc(desc=Desc(), res=[])
            await env.driver.send(beats, record)
            set_arrivals(allocs, view, record.beat_cycles)
            await env.drain()
            erased = sum(len(alloc.erased) for alloc in allocs)
            dut._log.info(f"batch {batch}: errors {applied}, {erased} REs erased, {view.dropped} beats dropped, "
                          f"{sum(view.skipped)} skipped, {view.closed} closed, {view.short} SHORT, "
                          f"{view.notlast} NOTLAST")
            await check_idle(env, events, err_bits, f"batch {batch}")
        env.finish()
        dut._log.info(f"endings {endings(env)}")
        assert env.sb.latency_checked > 0 and env.sb.latency_unknown == 0, \
            f"{env.sb.latency_checked} REs timed, {env.sb.latency_unknown} without an arrival cycle"
    await bounded(dut, body(), 3_000_000)


# CASES FOUND BY THE SOAK
def zero_channel(sym, group, H):
    return tuple(tuple((0, 0) for _ in row) for row in H)


@cocotb.test()
async def test_soak_latency_cap_drop(dut):
    """A cap-11 allocation starts right behind the last group of a 4-layer allocation with twin channel columns,
    whose REs search into their top-ups until the cap broadcast cuts them. The REs of the cap-11 allocation must
    still leave within 4 x 11 + 200 cycles of their received vectors. Found by test_soak_idle_restart at seed 3 and
    kept with its own stimulus seed."""
    async def body():
        env = Env(dut, seed=2)
        await env.start(pool_max=4095)
        wide = env.make(Desc(nprb=2, nsym=2, layers=4, qm=4, group=12, order=2, radius=2, frac=0, avg=4, cap=424,
                             clip=125, alloc_num=1), snr_db=39.2, channel_fn=twin_columns)
        narrow = env.make(Desc(nprb=1, nsym=2, layers=1, qm=2, group=12, order=0, radius=0, frac=1, avg=11, cap=11,
                               clip=127, alloc_num=2), snr_db=36, channel_fn=zero_channel)
        await env.submit(wide)
        await env.submit(narrow)
        await env.send(wide, pause_after={5: 73, 20: 145, 36: 16})
        env.driver.p_gap = 0.3
        await env.send(narrow)
        await env.drain()
        dut._log.info(f"4-layer allocation: last received vector at cycle {max(wide.rx_cycle.values())}, last LLR "
                      f"beat at {wide.llr_cycles[-1]}. Cap-11 allocation: first received vector at "
                      f"{narrow.rx_cycle[0]}, first LLR beat at {narrow.llr_cycles[0]}")
        env.finish()
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_soak_latency_cap_broadcast_burst(dut):
    """A 3-layer 256-QAM allocation with twin channel columns, AVG = CAP = 512, keeps every context on REs that
    search to their finish-by time. A cap-100 allocation behind it cuts those still searching at once with its cap
    broadcast, and the oldest of them must still leave within 4 x 512 + 200 cycles of its received vector. Found by
    test_soak_idle_restart at seed 6 with HSD_FULL=1."""
    async def body():
        env = Env(dut, seed=1)
        await env.start(pool_max=4095)
        wide = env.make(Desc(nprb=1, nsym=11, layers=3, qm=8, group=12, order=2, radius=4, frac=3, avg=512, cap=512,
                             clip=127, alloc_num=1), snr_db=13.2, channel_fn=twin_columns)
        narrow = env.make(Desc(nprb=2, nsym=1, layers=1, qm=4, group=6, order=1, radius=7, frac=3, avg=1, cap=100,
                               clip=1, alloc_num=2), snr_db=20)
        await env.run([wide, narrow])
        dut._log.info(f"{sum(stat['cut'] for stat in wide.stat)} REs of the 3-layer allocation cut")
        env.finish()
    await bounded(dut, body(), 100_000)
