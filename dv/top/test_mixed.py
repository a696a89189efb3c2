import cocotb

from hsd_env import Desc, Env, bounded, env_int, twin_columns, zero_diagonal_case, zero_y


def alloc_numbers():
    number = 0
    while True:
        yield number
        number = (number + 1) % 256


@cocotb.test()
async def test_rank_interleave(dut):
    """Rank 1 and 2 allocations between rank 4 ones, pushed back to back."""
    async def body():
        env = Env(dut)
        await env.start()
        numbers = alloc_numbers()
        nprb = env_int("HSD_MIXED_PRB", 1, 4)
        plan = [(4, 6), (1, 4), (4, 8), (2, 6), (4, 4), (1, 8), (2, 2), (4, 6)]
        allocs = [env.make(Desc(nprb=nprb, layers=layers, qm=qm, group=(4, 6, 12)[index % 3], avg=max(layers, 32),
                                cap=128, alloc_num=next(numbers)), snr_db=18)
                  for index, (layers, qm) in enumerate(plan)]
        env.spawn(env.pool_watch(300))
        await env.run(allocs)
        env.finish()
    await bounded(dut, body(), 300_000)


@cocotb.test()
async def test_modulation_change(dut):
    """QPSK, 256-QAM and 16-QAM allocations at rank 4 follow each other while the engines are busy."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_MIXED_PRB", 2, 8)
        allocs = [env.make(Desc(nprb=nprb, layers=4, qm=qm, group=4, avg=48, cap=256, alloc_num=index), snr_db=snr)
                  for index, (qm, snr) in enumerate([(8, 15), (2, 10), (8, 25), (4, 12), (6, 20)])]
        await env.run(allocs)
        env.finish()
    await bounded(dut, body(), 300_000)


@cocotb.test()
async def test_distance_ties(dut):
    """A zero received vector and identical channel columns make equal distances everywhere."""
    async def body():
        env = Env(dut)
        await env.start()
        allocs = [
            env.make(Desc(layers=4, qm=4, avg=64, cap=256, alloc_num=1), re_fn=zero_y),
            env.make(Desc(layers=2, qm=6, unlimited=True, radius=0, alloc_num=2), re_fn=zero_y),
            env.make(Desc(layers=2, qm=4, unlimited=True, radius=1, clip=40, alloc_num=3), snr_db=25,
                     channel_fn=twin_columns),
            env.make(Desc(layers=4, qm=2, avg=16, cap=64, alloc_num=4), re_fn=zero_y, channel_fn=twin_columns),
        ]
        await env.run(allocs)
        env.finish()
    await bounded(dut, body(), 300_000)


@cocotb.test()
async def test_zero_diagonal(dut):
    """Two identical columns give a zero R diagonal, and both layers are still detected."""
    await bounded(dut, zero_diagonal_case(dut, 0), 300_000)


@cocotb.test()
async def test_zero_diagonal_sorted(dut):
    """The same rank-deficient channel under sorted QR."""
    await bounded(dut, zero_diagonal_case(dut, 1), 300_000)


@cocotb.test()
async def test_budgeted_behind_unlimited(dut):
    """Budgeted REs pushed behind an unlimited allocation are taken only once it has left, and then meet their
    latency bound."""
    async def body():
        env = Env(dut)
        await env.start()
        first = env.make(Desc(nprb=1, layers=4, qm=4, group=4, unlimited=True, alloc_num=1), snr_db=16)
        behind = env.make(Desc(nprb=2, layers=4, qm=6, group=4, avg=32, cap=64, alloc_num=2), snr_db=12)
        second = env.make(Desc(nprb=1, layers=2, qm=8, group=6, unlimited=True, alloc_num=3), snr_db=20)
        last = env.make(Desc(nprb=1, layers=4, qm=4, group=12, avg=16, cap=32, alloc_num=4), snr_db=12)
        allocs = [first, behind, second, last]
        await env.run(allocs)
        env.finish()
        for unlimited, budgeted in ((first, behind), (second, last)):
            taken = min(budgeted.rx_cycle.values())
            left = unlimited.llr_cycles[-1]
            dut._log.info(f"unlimited allocation left at cycle {left}, first budgeted RE taken at {taken}")
            assert taken > left, f"budgeted RE taken at cycle {taken}, before the unlimited allocation left at {left}"
        assert env.sb.latency_checked == behind.desc.num_re + last.desc.num_re
    await bounded(dut, body(), 300_000)
