import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from hsd_env import QUEUE_DEPTH, Desc, Env, bounded, env_int, partial_flush, reorder_stall


@cocotb.test()
async def test_reorder_full(dut):
    """A held sink fills the 512-slot reorder buffer, the input stalls, and everything drains after release."""
    async def body():
        env = Env(dut)
        await env.start()
        desc = Desc(nprb=env_int("HSD_FLOW_PRB", 50, 100), layers=1, qm=2, group=12, avg=4, cap=64, alloc_num=3)
        await reorder_stall(env, env.make(desc, snr_db=20))
        env.finish()
    await bounded(dut, body(), 400_000)


@cocotb.test()
async def test_backpressure(dut):
    """Random tready on both outputs and random gaps on the input, over mixed allocations."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_latency = False
        env.llr.set_ready(p_ready=0.4)
        env.stat.set_ready(p_ready=0.6)
        env.driver.p_gap = 0.3
        nprb = env_int("HSD_FLOW_PRB", 2, 8)
        plan = [(4, 8, 20), (2, 4, 15), (1, 6, 25), (3, 2, 10), (4, 6, 18)]
        allocs = [env.make(Desc(nprb=nprb, nsym=2, layers=layers, qm=qm, group=(12, 4, 6)[index % 3], avg=48,
                                cap=192, stat_en=index != 2, alloc_num=index + 10), snr_db=snr)
                  for index, (layers, qm, snr) in enumerate(plan)]
        env.spawn(env.pool_watch(250))
        await env.run(allocs)
        env.finish()
    await bounded(dut, body(), 400_000)


@cocotb.test()
async def test_partial_flush_between_symbols(dut):
    """One PRB, one layer, QPSK: the 24 bytes of symbol 0 leave as a full and a flushed partial beat."""
    desc = Desc(nprb=1, nsym=2, layers=1, qm=2, group=4)
    last_of_symbol = 3 * (desc.layers + desc.group) - 1
    await bounded(dut, partial_flush(dut, last_of_symbol), 100_000)


@cocotb.test()
async def test_partial_flush_inside_symbol(dut):
    """A pause after the first group of a symbol flushes a partial beat in the middle of the allocation."""
    desc = Desc(nprb=1, nsym=2, layers=1, qm=2, group=4)
    await bounded(dut, partial_flush(dut, desc.layers + desc.group - 1), 100_000)


# SMALL-RE OUTPUT STRESS
class StallMonitor:
    """Counts cycles with tvalid high and tready low on one output."""

    def __init__(self, dut, sink):
        self.dut = dut
        self.sink = sink
        self.run_length = 0
        self.longest = 0
        self.total = 0
        self.partial = 0  # partial beats that had to wait

    def clear(self):
        self.run_length = self.longest = self.total = self.partial = 0

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.sink.valid.value) and not int(self.sink.ready.value):
                if self.run_length == 0 and self.sink.keep is not None:
                    self.partial += int(self.sink.keep.value) != 0xFFFF and not int(self.sink.last.value)
                self.run_length += 1
                self.total += 1
                self.longest = max(self.longest, self.run_length)
            else:
                self.run_length = 0


async def stall_pattern(dut, sink, rng, hold_cycles, ready_cycles, p_ready=1.0):
    while True:
        sink.set_ready(hold=True)
        await ClockCycles(dut.clk, rng.randint(*rng.choice(hold_cycles)))
        sink.set_ready(p_ready=p_ready)
        await ClockCycles(dut.clk, rng.randint(*rng.choice(ready_cycles)))


def small_allocs(env, rng, count, first_num):
    """Low SNR and F of 0 or 1 keep most LLRs below the clip level, so a misplaced byte changes a value."""
    allocs = []
    for index in range(count):
        desc = Desc(nprb=rng.choice((1, 2, 3)), nsym=rng.choice((1, 2)), layers=1, qm=2,
                    group=rng.choice((4, 6, 12)), avg=8, cap=16, frac=rng.choice((0, 1)), clip=rng.choice((60, 127)),
                    alloc_num=(first_num + index) & 0xFF)
        allocs.append(env.make(desc, snr_db=rng.choice((0, 5, 10))))
    return allocs


def source_pauses(rng, alloc):
    """Places source pauses after received-vector beats, some just past the 16-cycle flush wait."""
    positions = [position for position, beat in enumerate(alloc.beats[:-1]) if beat.re >= 0]
    return {position: rng.randint(*rng.choice(((17, 24), (40, 200))))
            for position in rng.sample(positions, min(len(positions), rng.randint(3, 5)))}


async def stream(env, allocs, rng):
    """Pushes the descriptors and sends the allocations back to back with source pauses, then drains."""
    async def sender():
        for alloc in allocs:
            while alloc.tag < 0:
                await ClockCycles(env.dut.clk, 8)
            await env.send(alloc, pause_after=source_pauses(rng, alloc))

    task = env.spawn(sender())
    for alloc in allocs:
        while await env.queue_held() >= QUEUE_DEPTH - 1:
            await ClockCycles(env.dut.clk, 32)
        await env.submit(alloc)
    await task
    await env.drain()


def partial_beats(env):
    return sum(1 for _, _, keep, last, _ in env.llr.beats if keep != 0xFFFF and not last)


async def small_re_phase(env, rng, name, monitors, count, llr_pattern=None, stat_pattern=None):
    """Streams small allocations under the given tready patterns and returns the longest wait on each output."""
    dut = env.dut
    for monitor in monitors.values():
        monitor.clear()
    tasks = []
    for sink, pattern in ((env.llr, llr_pattern), (env.stat, stat_pattern)):
        if pattern is not None:
            tasks.append(env.spawn(stall_pattern(dut, sink, random.Random(rng.random()), *pattern)))
    await stream(env, small_allocs(env, rng, count, len(env.sb.expected) + 40), rng)
    for task in tasks:
        task.cancel()
    env.llr.set_ready()
    env.stat.set_ready()

    for port, monitor in monitors.items():
        dut._log.info(f"{name}: {port} waited {monitor.total} cycles, longest {monitor.longest}, "
                      f"{monitor.partial} partial beats held")
    return {port: monitor.longest for port, monitor in monitors.items()}


@cocotb.test()
async def test_small_re_one_sided_stall(dut):
    """One-layer QPSK allocations with one output held for hundreds of cycles while the other is always ready."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_latency = False
        env.driver.p_gap = 0.2
        rng = random.Random(env.seed + 11)
        long_holds = ([(150, 450)], [(1, 8), (30, 200)])
        monitors = {"llr": StallMonitor(dut, env.llr), "stat": StallMonitor(dut, env.stat)}
        for monitor in monitors.values():
            env.spawn(monitor.run())

        # LLR held
        longest = await small_re_phase(env, rng, "LLR held", monitors, 10, llr_pattern=long_holds)
        assert longest["llr"] >= 150, f"LLR output waited at most {longest['llr']} cycles"

        # Status held
        longest = await small_re_phase(env, rng, "status held", monitors, 10, stat_pattern=long_holds)
        assert longest["stat"] >= 150, f"status output waited at most {longest['stat']} cycles"

        env.finish()
        await env.check_counters()
        flushed = partial_beats(env)
        dut._log.info(f"{len(env.sb.expected)} allocations, {flushed} partial LLR beats before tlast")
        assert flushed > 0, "no partial LLR beat was flushed"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_small_re_random_stalls(dut):
    """One-layer QPSK allocations with independent random stalls on both outputs and gaps on the input."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_latency = False
        env.driver.p_gap = 0.2
        rng = random.Random(env.seed + 12)
        mixed = [(1, 20), (100, 300)]
        monitors = {"llr": StallMonitor(dut, env.llr), "stat": StallMonitor(dut, env.stat)}
        for monitor in monitors.values():
            env.spawn(monitor.run())

        longest = await small_re_phase(env, rng, "random stalls", monitors, 12,
                                       llr_pattern=(mixed, mixed, 0.7), stat_pattern=(mixed, mixed, 0.7))
        assert min(longest.values()) >= 50, f"longest waits {longest} cycles"

        env.finish()
        await env.check_counters()
        flushed = partial_beats(env)
        dut._log.info(f"{len(env.sb.expected)} allocations, {flushed} partial LLR beats before tlast")
        assert flushed > 0, "no partial LLR beat was flushed"
    await bounded(dut, body(), 60_000)
