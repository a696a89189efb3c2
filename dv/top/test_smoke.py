import cocotb

from hsd_env import Desc, Env, bounded

LAYERS = (1, 2, 3, 4)
MODULATIONS = (2, 4, 6, 8)


def soft_allocs(env):
    allocs = []
    for layers in LAYERS:
        for qm in (4, 8):
            desc = Desc(nprb=1, layers=layers, qm=qm, group=(4, 6, 12)[layers % 3], order=layers % 3, soft=True,
                        post=layers % 2 == 0, avg=max(layers, 24), cap=96, alloc_num=len(allocs))
            allocs.append(env.make(desc, snr_db=12))
    return allocs


def smoke_allocs(env, unlimited):
    allocs = []
    for layers in LAYERS:
        for qm in MODULATIONS:
            if unlimited:
                desc = Desc(nprb=1, layers=layers, qm=qm, group=4, unlimited=True, radius=1, clip=127, frac=2,
                            avg=layers, cap=layers, alloc_num=len(allocs))
                allocs.append(env.make(desc, snr_db=30))
            else:
                desc = Desc(nprb=1, layers=layers, qm=qm, group=4, avg=max(layers, 24), cap=96,
                            alloc_num=len(allocs))
                allocs.append(env.make(desc, snr_db=15))
    return allocs


async def smoke(dut, unlimited):
    env = Env(dut)
    await env.start()
    await env.run(smoke_allocs(env, unlimited))
    await env.read_pool()
    env.finish()
    await env.check_counters()


async def soft_smoke(dut):
    env = Env(dut)
    await env.start()
    env.need_apr()
    allocs = soft_allocs(env)
    await env.run(allocs)
    await env.read_pool()
    env.finish()
    await env.check_counters()
    assert all(alloc.apr_beats for alloc in allocs), "a soft allocation sent no a priori beats"


@cocotb.test()
async def test_budgeted(dut):
    await bounded(dut, smoke(dut, False), 200_000)


@cocotb.test()
async def test_unlimited(dut):
    await bounded(dut, smoke(dut, True), 200_000)


@cocotb.test()
async def test_soft(dut):
    """Soft allocations with their a priori bytes at every rank, in both output modes and every order mode."""
    await bounded(dut, soft_smoke(dut), 200_000)
