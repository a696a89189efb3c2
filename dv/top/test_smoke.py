import cocotb

from hsd_env import Desc, Env, bounded

LAYERS = (1, 2, 3, 4)
MODULATIONS = (2, 4, 6, 8)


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


@cocotb.test()
async def test_budgeted(dut):
    await bounded(dut, smoke(dut, False), 200_000)


@cocotb.test()
async def test_unlimited(dut):
    await bounded(dut, smoke(dut, True), 200_000)
