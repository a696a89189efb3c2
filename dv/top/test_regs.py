import cocotb
from cocotb.triggers import ClockCycles

from hsd_env import (ERR_BADDESC, ERR_MISORDER, ERR_POOLWR, ERR_QFULL, ID_VALUE, POOL_MAX_RESET, QUEUE_DEPTH,
                     REG_CTRL, REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3, REG_ERR, REG_ERR_EN, REG_ID, REG_POOL,
                     REG_POOL_MAX, REG_STATUS, REG_TAIL_COUNT, REG_ZAPR_COUNT, Desc, Env, bounded, misorder_trial)

RW_MASKS = {
    REG_CTRL: 0x1,
    REG_ERR_EN: 0x3FF,
    REG_DESC0: 0x01FF01FF,
    REG_DESC1: 0x7FF3FF7F,
    REG_DESC2: 0x03FF03FF,
    REG_DESC3: 0x0000FF7F,
}
UNDEFINED = (0x058, 0x05C, 0x100, 0x7FC, 0xFFC)


@cocotb.test()
async def test_register_map(dut):
    """Reset values, read-write masks and undefined addresses."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        assert await apb.read(REG_ID) == ID_VALUE
        assert await apb.read(REG_POOL_MAX) == POOL_MAX_RESET
        assert await apb.read(REG_POOL) == POOL_MAX_RESET
        for offset, mask in RW_MASKS.items():
            assert await apb.read(offset) == 0, f"register 0x{offset:03x} not 0 after reset"
            for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0):
                await apb.write(offset, pattern)
                seen = await apb.read(offset)
                assert seen == pattern & mask, \
                    f"register 0x{offset:03x}: wrote 0x{pattern:08x}, read 0x{seen:08x}, mask 0x{mask:08x}"
        for offset, name in ((REG_TAIL_COUNT, "TAIL_COUNT"), (REG_ZAPR_COUNT, "ZAPR_COUNT")):
            await apb.write(offset, 0xFFFFFFFF)
            assert await apb.read(offset) == 0, f"{name} not 0 after reset or taken a write"
        for offset in UNDEFINED:
            await apb.write(offset, 0xFFFFFFFF)
            assert await apb.read(offset) == 0, f"undefined address 0x{offset:03x} does not read 0"
        assert apb.waits == 0, f"{apb.waits} APB wait states on a zero-wait slave"
        assert await apb.read(REG_STATUS) == 0
        env.finish()
    await bounded(dut, body(), 20_000)


BAD_DESCRIPTORS = {
    "no layers": dict(layers=0, avg=4),
    "five layers": dict(layers=5, avg=5, cap=5),
    "QM 3": dict(qm=3),
    "QM 10": dict(qm=10),
    "QM 0": dict(qm=0),
    "group 5": dict(group=5),
    "group 8": dict(group=8),
    "no PRB": dict(nprb=0),
    "past PRB 273": dict(first_prb=200, nprb=74),
    "no symbol": dict(nsym=0),
    "15 symbols": dict(nsym=15),
    "order 3": dict(order=3),
    "budget below layers": dict(layers=4, avg=3, cap=64),
    "cap below budget": dict(avg=64, cap=63),
    "cap 513": dict(avg=64, cap=513),
    "clip 0": dict(clip=0),
}
GOOD_DESCRIPTORS = {
    "last PRB": dict(first_prb=272, nprb=1),
    "all PRBs": dict(first_prb=0, nprb=273, group=12),
    "14 symbols": dict(nsym=14),
    "tight budget": dict(layers=4, avg=4, cap=4),
    "cap 512": dict(avg=512, cap=512),
    "group 6": dict(group=6, nprb=1),
    "clip 1 F 3": dict(clip=1, frac=3),
    "sorted": dict(order=1, radius=0, unlimited=True),
    "minimum residual": dict(order=2),
    "radius 2": dict(radius=2),
    "radius 7": dict(radius=7, order=2, frac=3),
}


@cocotb.test()
async def test_push_checks(dut):
    """Every field check refuses a push with pslverr and BADDESC, and a full queue with QFULL."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        for name, fields in BAD_DESCRIPTORS.items():
            await env.push(Desc(**fields), expect_error=True)
            err = await apb.read(REG_ERR)
            assert err == ERR_BADDESC, f"{name}: ERR 0x{err:02x} after a refused push"
            assert (await apb.read(REG_STATUS) >> 8) & 0x1F == 0, f"{name}: the refused push took an entry"
            await apb.write(REG_ERR, ERR_BADDESC)
            assert await apb.read(REG_ERR) == 0, f"{name}: W1C did not clear BADDESC"

        held = 0
        for name, fields in GOOD_DESCRIPTORS.items():
            await env.push(Desc(**fields))
            held += 1
            status = await apb.read(REG_STATUS)
            assert (status >> 8) & 0x1F == held, f"{name}: STATUS 0x{status:08x} with {held} entries pushed"
        while held < QUEUE_DEPTH:
            await env.push(Desc())
            held += 1
        status = await apb.read(REG_STATUS)
        assert (status >> 8) & 0x1F == QUEUE_DEPTH and (status >> 16) & 0x1F == QUEUE_DEPTH, \
            f"STATUS 0x{status:08x} with a full queue"
        await env.push(Desc(), expect_error=True)
        assert await apb.read(REG_ERR) == ERR_QFULL
        assert (await apb.read(REG_STATUS) >> 8) & 0x1F == QUEUE_DEPTH
        await env.push(Desc(layers=0), expect_error=True)
        assert await apb.read(REG_ERR) & ERR_BADDESC
        await apb.write(REG_ERR, ERR_QFULL)
        assert await apb.read(REG_ERR) == ERR_BADDESC, "W1C of QFULL touched BADDESC"
        env.finish()
    await bounded(dut, body(), 50_000)


@cocotb.test()
async def test_pool_max_write(dut):
    """POOL_MAX takes a value in range only while the block is idle."""
    async def body():
        env = Env(dut)
        await env.start()
        apb = env.apb
        for value in (2048, 512, 4095):
            await apb.write(REG_POOL_MAX, value)
            assert await apb.read(REG_POOL_MAX) == value
            assert await apb.read(REG_POOL) == value, "P is not POOL_MAX after a write"
        for value in (511, 0, 100):
            await apb.write(REG_POOL_MAX, value, expect_error=True)
            assert await apb.read(REG_POOL_MAX) == 4095
            assert await apb.read(REG_ERR) & ERR_POOLWR
            await apb.write(REG_ERR, ERR_POOLWR)
        env.pool_max = 4095

        # A held entry alone makes the block busy
        alloc = env.make(Desc(nprb=4, layers=4, qm=8, avg=64, cap=256, alloc_num=1), snr_db=12)
        await env.submit(alloc)
        await apb.write(REG_POOL_MAX, 1024, expect_error=True)
        sender = env.spawn(env.send(alloc))
        await ClockCycles(dut.clk, 300)
        await apb.write(REG_POOL_MAX, 1024, expect_error=True)
        assert await apb.read(REG_ERR) & ERR_POOLWR
        await env.read_pool()
        await sender
        await env.drain()
        await apb.write(REG_POOL_MAX, 1024)
        env.pool_max = 1024
        assert await apb.read(REG_POOL) == 1024
        env.finish()
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_irq(dut):
    """irq follows ERR and ERR_EN."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        await env.push(Desc(clip=0), expect_error=True)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0, "irq high with ERR_EN clear"
        await apb.write(REG_ERR_EN, ERR_QFULL)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0, "irq high for a disabled error bit"
        await apb.write(REG_ERR_EN, ERR_BADDESC)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 1, "irq low with BADDESC set and enabled"
        await apb.write(REG_ERR, ERR_BADDESC)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0, "irq high after ERR was cleared"
        await apb.write(REG_ERR_EN, 0x7F)
        await env.push(Desc(nsym=0), expect_error=True)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 1
        await apb.write(REG_ERR_EN, 0)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0, "irq high after ERR_EN was cleared"
        env.finish()
    await bounded(dut, body(), 20_000)


async def set_and_clear_trial(env, beat_delay, clear):
    """Offers one stray beat beat_delay cycles after a W1C of MISORDER starts. Returns the edges, counted from
    the start, at which the bit was set (seen on irq) and at which the write took effect, and ERR afterwards."""
    async def access():
        await env.apb.write(REG_ERR, ERR_MISORDER)

    rise, write_edge, _ = await misorder_trial(env, beat_delay, access if clear else None)
    return rise, write_edge, await env.apb.read(REG_ERR) & ERR_MISORDER


@cocotb.test()
async def test_w1c_set_wins(dut):
    """A set and a W1C clear of MISORDER in one cycle leave the bit set."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        set_edge, _, bit = await set_and_clear_trial(env, 0, False)
        assert set_edge is not None and bit, "the stray beat did not set MISORDER"
        offsets = set()
        for beat_delay in range(0, 7):
            _, write_edge, bit = await set_and_clear_trial(env, beat_delay, True)
            offset = write_edge - (set_edge + beat_delay)
            offsets.add(offset)
            expected = int(offset <= 0)
            assert bool(bit) == bool(expected), \
                f"W1C {offset} cycles after the set edge left MISORDER at {int(bool(bit))}"
        assert 0 in offsets, f"no trial met the set edge, offsets {sorted(offsets)}"
        env.finish()
    await bounded(dut, body(), 50_000)
