import cocotb
from cocotb.triggers import ClockCycles

from hsd_env import (ERR_BADDESC, ERR_MISORDER, ID_VALUE, POOL_MAX_RESET, REG_ALLOC_COUNT, REG_CAP_COUNT, REG_CTRL,
                     REG_CUT_COUNT, REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3, REG_ERR, REG_ERR_COUNT, REG_ERR_EN,
                     REG_EXH_COUNT, REG_ID, REG_NODES_HI, REG_NODES_LO, REG_POOL, REG_POOL_MAX, REG_PUSH,
                     REG_RE_COUNT, REG_STATUS, REG_TAIL_COUNT, Alloc, Beat, Desc, Env, bounded, ingest_view)

RELEASE_WAITS = 2  # the block leaves reset at the third rising edge after rst_n rises

RESET_VALUES = {
    REG_ID: ID_VALUE,
    REG_CTRL: 0,
    REG_STATUS: 0,
    REG_ERR: 0,
    REG_ERR_EN: 0,
    REG_POOL_MAX: POOL_MAX_RESET,
    REG_POOL: POOL_MAX_RESET,
    REG_NODES_LO: 0,
    REG_NODES_HI: 0,
    REG_RE_COUNT: 0,
    REG_EXH_COUNT: 0,
    REG_CAP_COUNT: 0,
    REG_CUT_COUNT: 0,
    REG_TAIL_COUNT: 0,
    REG_ALLOC_COUNT: 0,
    REG_ERR_COUNT: 0,
    REG_DESC0: 0,
    REG_DESC1: 0,
    REG_DESC2: 0,
    REG_DESC3: 0,
}


async def check_reset_values(env):
    for offset, value in RESET_VALUES.items():
        seen = await env.apb.read(offset)
        assert seen == value, f"register 0x{offset:03x} reads 0x{seen:08x} after reset, expected 0x{value:08x}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of an allocation, then the block starts clean and works."""
    async def body():
        env = Env(dut)
        await env.start()
        await env.apb.write(REG_ERR_EN, 0x7F)
        first = env.make(Desc(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=1), snr_db=20)
        busy = env.make(Desc(nprb=8, nsym=2, layers=4, qm=8, avg=64, cap=512, alloc_num=2), snr_db=12)
        await env.submit(first)
        await env.send(first)
        await env.drain()
        await env.submit(busy)
        sender = env.spawn(env.send(busy))
        await ClockCycles(dut.clk, 700)
        assert len(busy.rx_cycle) > 0, "the allocation had not started when reset came"
        await env.reset()
        assert not await sender, "the input beat sequence finished before reset"
        await check_reset_values(env)

        # The interrupted allocation never finishes, and a new one runs normally
        await env.apb.write(REG_CTRL, 1)
        again = env.make(Desc(nprb=2, layers=4, qm=6, avg=64, cap=256, alloc_num=3), snr_db=20)
        await env.run([again])
        env.finish()
        assert env.sb.checked_res == first.desc.num_re + again.desc.num_re
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_access_first_cycle(dut):
    """An APB read and an input beat are presented in the first cycle after rst_n rises."""
    async def body():
        env = Env(dut)
        await env.start()
        alloc = env.make(Desc(nprb=1, layers=3, qm=4, avg=32, cap=64, alloc_num=4), snr_db=20)

        # Reset with the access and the beat already set up for the first cycle after release
        await env.assert_reset(6)
        beat = env.spawn(env.send(alloc))
        data, error = await env.apb._access(REG_ID, False, first_edge=False)
        assert data == ID_VALUE and not error, f"first read after reset gave 0x{data:08x}, pslverr {error}"
        assert env.apb.last_waits == RELEASE_WAITS, \
            f"first read after reset took {env.apb.last_waits} wait states, expected {RELEASE_WAITS}"

        # No beat may be taken before a descriptor is pending and the block is enabled
        await ClockCycles(dut.clk, 20)
        assert not alloc.beat_cycles, "an input beat was taken with no descriptor pending"
        await env.apb.write(REG_CTRL, 1)
        await env.submit(alloc)
        await beat
        await env.drain()
        env.finish()
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_drop_until_flag(dut):
    """After reset, the tail of an interrupted allocation is dropped until a flagged first beat."""
    async def body():
        env = Env(dut)
        await env.start()
        old = env.make(Desc(nprb=1, layers=2, qm=4, alloc_num=5), snr_db=20)
        new = env.make(Desc(nprb=1, nsym=2, layers=2, qm=6, avg=32, cap=64, alloc_num=5), snr_db=20)
        tail = old.beats[5:]
        await env.submit(new)
        await env.driver.send(tail)
        await env.send(new)
        await env.drain()
        view = ingest_view([new.desc], tail + new.beats)
        assert view.dropped == len(tail) and all(item is not None for item in view.used[0])
        env.finish()
        err = await env.apb.read(REG_ERR)
        assert err & ERR_MISORDER, f"ERR 0x{err:02x} without MISORDER after dropped beats"
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_alloc_number_mismatch(dut):
    """A flagged beat with another allocation number is dropped with its allocation."""
    async def body():
        env = Env(dut)
        await env.start()
        await env.apb.write(REG_ERR_EN, ERR_MISORDER)
        right = env.make(Desc(nprb=1, layers=4, qm=4, avg=32, cap=128, alloc_num=7), snr_db=20)
        wrong = env.make(Desc(nprb=1, layers=4, qm=4, avg=32, cap=128, alloc_num=9), snr_db=20)
        await env.submit(right)
        await env.driver.send(wrong.beats)
        await ClockCycles(dut.clk, 50)
        assert int(dut.irq.value) == 1, "irq low after a mismatched allocation number"
        assert not env.llr.beats, "data of the mismatched allocation came out"
        await env.send(right)
        await env.drain()
        env.finish()
        assert await env.apb.read(REG_ERR) & ERR_MISORDER
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_error_meets_reset(dut):
    """Reset lands on a refused push and on stray beats dropped every cycle, and no event survives it. A refused
    push as the first access after reset is counted."""
    async def body():
        env = Env(dut)
        await env.start()
        await env.push(Desc(alloc_num=1))
        record = Alloc(desc=Desc(), res=[])
        strays = [Beat(0x77770000 + index, 1 << 3, 0) for index in range(400)]
        env.spawn(env.driver.send(strays, record))
        await ClockCycles(dut.clk, 60)
        await env.push(Desc(qm=3, alloc_num=2), expect_error=True)
        push_edge = env.apb.last_edge
        await env.reset(release_wait=0)
        assert push_edge in record.beat_cycles and len(record.beat_cycles) < len(strays)
        for _ in range(2):
            err, count = await env.apb.read(REG_ERR), await env.apb.read(REG_ERR_COUNT)
            assert (err, count) == (0, 0), f"ERR 0x{err:02x}, ERR_COUNT {count} after reset, expected 0 and 0"
            await ClockCycles(dut.clk, 20)

        # A push of the reset descriptor (no layers) presented before the block leaves reset
        await env.assert_reset(4)
        _, error = await env.apb._access(REG_PUSH, True, 1, first_edge=False)
        assert env.apb.last_waits == RELEASE_WAITS, f"{env.apb.last_waits} wait states, expected {RELEASE_WAITS}"
        err, count = await env.apb.read(REG_ERR), await env.apb.read(REG_ERR_COUNT)
        assert (error, err, count) == (1, ERR_BADDESC, 1), \
            f"first push after reset: pslverr {error}, ERR 0x{err:02x}, ERR_COUNT {count}"
        env.finish()
    await bounded(dut, body(), 20_000)


@cocotb.test()
async def test_reset_outputs_held(dut):
    """Reset while the LLR output holds a beat that the sink refuses, with the status sink stopped behind it. The
    beats are gone after reset and the next allocation starts again from tag 0."""
    async def body():
        env = Env(dut)
        await env.start()
        first = env.make(Desc(nprb=2, layers=2, qm=4, avg=16, cap=64, alloc_num=1), snr_db=20)
        env.llr.set_ready(hold=True)
        await env.submit(first)
        await env.send(first)
        waited = 0
        while env.llr.pending is None:
            await ClockCycles(dut.clk, 1)
            waited += 1
            assert waited < 2000, "the LLR output never offered a beat"
        env.stat.set_ready(hold=True)
        await ClockCycles(dut.clk, 50)
        taken = len(env.llr.beats), len(env.stat.beats)
        await env.reset()
        env.llr.set_ready()
        env.stat.set_ready()
        await ClockCycles(dut.clk, 300)
        assert (len(env.llr.beats), len(env.stat.beats)) == taken, "a beat left after reset with nothing in flight"
        await check_reset_values(env)

        await env.apb.write(REG_CTRL, 1)
        again = env.make(Desc(nprb=1, layers=4, qm=4, avg=32, cap=64, alloc_num=1), snr_db=20)
        await env.run([again])
        env.finish()
        assert again.tag == 0 and env.sb.checked_res == again.desc.num_re
    await bounded(dut, body(), 50_000)
