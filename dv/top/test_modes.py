import cocotb

import hsd_model as model
from hsd_env import Desc, Env, bounded, detect, env_int

# Per radius code: (layers, Qm, group, AVG, CAP, SNR) budgeted and (layers, Qm, group, SNR) unlimited
BUDGETED = [(4, 8, 4, 64, 256, 18), (3, 6, 6, 48, 128, 14), (4, 4, 12, 32, 128, 10), (2, 8, 4, 32, 64, 20),
            (4, 8, 4, 64, 512, 20), (1, 8, 6, 8, 16, 16), (3, 8, 12, 64, 256, 22), (4, 6, 4, 64, 256, 14)]
UNLIMITED = [(2, 4, 6, 14), (4, 2, 4, 8), (2, 6, 12, 18), (3, 4, 4, 12), (4, 4, 6, 16), (2, 8, 4, 24),
             (3, 2, 12, 6), (4, 6, 4, 22)]


def fixed_clip_differs(env, alloc):
    """REs of an adaptive-radius allocation whose model result under fixed clipping would differ."""
    fixed = alloc.clone(radius=model.RADIUS_FIXED)
    changed = 0
    for record in env.sb.records:
        if record.alloc is not alloc or record.det is None:
            continue
        other = detect(fixed.desc, alloc.used[record.index], alloc.pilot(record.index), record.limit)
        changed += other.llr != record.det.llr or other.res.nodes != record.det.res.nodes
    return changed


def overlaps(allocs):
    """Cycles by which each allocation's first received vector came before the previous one's last LLR."""
    return [previous.llr_cycles[-1] - current.rx_cycle[0] for previous, current in zip(allocs, allocs[1:])]


@cocotb.test()
async def test_radius_codes(dut):
    """Every radius code, budgeted and unlimited, over ranks 1 to 4 and QPSK to 256-QAM in one run."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_MODES_PRB", 1, 4)
        allocs = []
        for radius in range(8):
            layers, qm, group, avg, cap, snr = BUDGETED[radius]
            allocs.append(env.make(Desc(nprb=nprb, layers=layers, qm=qm, group=group, order=radius % 2,
                                        radius=radius, frac=radius % 4, clip=127 - 8 * radius, avg=avg, cap=cap,
                                        alloc_num=2 * radius), snr_db=snr))
            layers, qm, group, snr = UNLIMITED[radius]
            allocs.append(env.make(Desc(nprb=nprb, layers=layers, qm=qm, group=group, order=(radius + 1) % 2,
                                        radius=radius, frac=3 - radius % 4, clip=100, unlimited=True,
                                        alloc_num=2 * radius + 1), snr_db=snr))
        env.spawn(env.pool_watch(200))
        await env.run(allocs)
        env.finish()

        # Each adaptive code must have changed some result against fixed clipping
        for radius in range(2, 8):
            changed = sum(fixed_clip_differs(env, alloc) for alloc in allocs if alloc.desc.radius == radius)
            dut._log.info(f"radius {radius}: {changed} REs differ from fixed clipping")
            assert changed, f"radius {radius} gave the fixed-clip result on every RE, the case covers nothing"
    await bounded(dut, body(), 400_000)


@cocotb.test()
async def test_radius_change_busy(dut):
    """The radius code changes from one allocation to the next while the engines search the previous one."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_MODES_PRB", 2, 6)
        codes = [4, 0, 7, 1, 2, 5, 3, 6, 4]
        allocs = [env.make(Desc(nprb=nprb, layers=4, qm=(8, 6)[index % 2], group=4, radius=radius, order=index % 2,
                                frac=3, avg=64, cap=256, alloc_num=60 + index), snr_db=(12, 16, 20)[index % 3])
                  for index, radius in enumerate(codes)]
        await env.run(allocs)
        env.finish()
        overlap = overlaps(allocs)
        dut._log.info(f"cycles by which each allocation overlaps the previous one: {overlap}")
        assert min(overlap) > 0, "an allocation started after the previous one had left"
    await bounded(dut, body(), 400_000)


def stall_cycles(alloc, first, last):
    """Cycles that the beats from position first to last waited for tready, with the source always valid."""
    cycles = alloc.beat_cycles
    return sum(cycles[pos] - cycles[pos - 1] - 1 for pos in range(max(first, 1), last + 1))


@cocotb.test()
async def test_order_change_busy(dut):
    """The ordering mode changes between natural, sorted and minimum residual from one allocation to the next
    while QR works through a backlog of the previous one."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_MODES_PRB", 2, 6)
        orders = [0, 2, 1, 2, 0, 1, 2, 0]

        # The first allocation is long enough to build up the backlog
        allocs = [env.make(Desc(nprb=4 * nprb if index == 0 else nprb, layers=4, qm=(4, 2, 6)[index % 3], group=4,
                                order=order, radius=1, frac=2, avg=16, cap=64, alloc_num=80 + index),
                           snr_db=(22, 26)[index % 2])
                  for index, order in enumerate(orders)]
        await env.run(allocs)
        env.finish()

        # Light searches leave QR, at one matrix per 16 cycles for four REs, the slowest unit. Received vectors
        # that wait for tready in the last group of an allocation therefore show groups queued for QR when the
        # next allocation's first matrix follows.
        stalls = [stall_cycles(alloc, len(alloc.beats) - alloc.desc.group, len(alloc.beats) - 1)
                  for alloc in allocs[:-1]]
        rate = (allocs[-1].first_cycle - allocs[0].first_cycle) / sum(a.desc.num_re for a in allocs[:-1])
        dut._log.info(f"input stalls in the last group before each change of order: {stalls}, "
                      f"{rate:.2f} cycles per RE")
        assert min(stalls) > 0, f"QR had no backlog at some change of order, stalls {stalls}"
    await bounded(dut, body(), 400_000)
