import cocotb
from cocotb.triggers import ClockCycles

from hsd_env import ROB_SLOTS, Desc, Env, bounded, env_int, partial_flush


@cocotb.test()
async def test_reorder_full(dut):
    """A held sink fills the 512-slot reorder buffer, the input stalls, and everything drains after release."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_latency = False
        desc = Desc(nprb=env_int("HSD_FLOW_PRB", 50, 100), layers=1, qm=2, group=12, avg=4, cap=64, alloc_num=3)
        alloc = env.make(desc, snr_db=20)
        env.llr.set_ready(hold=True)
        env.stat.set_ready(hold=True)
        await env.submit(alloc)
        sender = cocotb.start_soon(env.send(alloc))

        # Wait for the input to stop moving
        quiet = 0
        seen = env.driver.accepted
        while quiet < 2000:
            await ClockCycles(dut.clk, 100)
            quiet = quiet + 100 if env.driver.accepted == seen else 0
            seen = env.driver.accepted
        held = len(alloc.rx_cycle)
        dut._log.info(f"input stalled with {held} of {desc.num_re} REs accepted")
        assert held >= ROB_SLOTS, f"input stalled at {held} REs, before the reorder buffer was full"
        assert held < desc.num_re, "the input never stalled"
        await env.read_pool()

        env.llr.set_ready()
        env.stat.set_ready()
        await sender
        await env.drain()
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
        cocotb.start_soon(env.pool_watch(250))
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
