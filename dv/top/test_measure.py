import cocotb
import numpy as np

import hsd_model as model
from hsd_env import Desc, Env, bounded, decode_nv, env_int, full_size, hard_bits

CYCLES_PER_RE_TARGET = 4.19
LSB_TARGET = 0.99
BER_MARGIN = 1.15


def report(dut, name, value, target, met):
    dut._log.info(f"{name}: {value} (target {target}) {'met' if met else 'MISSED'}")


@cocotb.test()
async def test_throughput(dut):
    """Sustained rate over four back-to-back copies at 4 layers, 256-QAM, budget 64, cap 512, with the latency
    of every RE."""
    async def body():
        nprb = env_int("HSD_MEASURE_PRB", 8, 52)
        missed = []
        for group in (4, 12):
            for snr in (10, 20, 30):
                env = Env(dut)
                await env.start()
                copies = [env.make(Desc(nprb=nprb, nsym=2, layers=4, qm=8, group=group, avg=64, cap=512,
                                        alloc_num=index), snr_db=snr) for index in range(4)]
                await env.run(copies)
                env.finish()
                per_copy = copies[0].desc.num_re
                sustained = (copies[3].first_cycle - copies[1].first_cycle) / (2 * per_copy)
                single = (copies[0].llr_cycles[-1] - copies[0].first_cycle) / per_copy
                met = sustained <= CYCLES_PER_RE_TARGET
                report(dut, f"cycles per RE, group {group}, {snr} dB, {nprb} PRB", f"{sustained:.3f}",
                       f"<= {CYCLES_PER_RE_TARGET}", met)
                dut._log.info(f"single copy: {single:.3f} cycles per RE, worst latency "
                              f"{env.sb.latency_max} cycles against {4 * 512 + 200}")
                if not met:
                    missed.append((group, snr, sustained))
        assert not missed, f"throughput target missed at {missed}"
    await bounded(dut, body(), 2_000_000)


@cocotb.test()
async def test_exactness(dut):
    """Unlimited search with no clipping: hard decisions equal exhaustive ML on every RE, and 99% of LLRs are
    within one LSB of floating-point max-log."""
    async def body():
        nprb = env_int("HSD_MEASURE_EXACT_PRB", 2, 20)
        nsym = 2 if full_size() else 1
        env = Env(dut)
        await env.start()
        plan = [(4, 4, 8), (2, 6, 14), (2, 8, 20)]
        allocs = [env.make(Desc(nprb=nprb, nsym=nsym, layers=layers, qm=qm, unlimited=True, radius=0, frac=1,
                                clip=127, alloc_num=index), snr_db=snr)
                  for index, (layers, qm, snr) in enumerate(plan)]
        await env.run(allocs)
        env.finish()
        missed = []
        for alloc in allocs:
            desc = alloc.desc
            wrong = 0
            near = total = inner = 0
            for index, re in enumerate(alloc.res):
                llr = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
                exact = model.maxlog_float(re.H, re.y, decode_nv(re.nv), desc.qm, desc.layers)
                ml = model.ml_exhaustive(re.H, re.y, desc.qm, desc.layers)
                for bit, value in enumerate(llr):
                    tie = abs(exact[bit]) < 1e-9
                    if value == 0 and not tie or value != 0 and hard_bits([value])[0] != ml[bit]:
                        wrong += 1
                expected = np.clip(exact * (1 << desc.frac), -desc.clip, desc.clip)
                error = np.abs(np.array(llr) - expected)
                near += int((error <= 1).sum())
                inner += int((np.abs(expected) < desc.clip).sum())
                total += len(llr)
            name = f"{desc.layers} layers, Qm {desc.qm}"
            report(dut, f"{name}: bits off the exhaustive ML point", wrong, "0", wrong == 0)
            report(dut, f"{name}: LLRs within one LSB of max-log", f"{near / total:.4f}",
                   f">= {LSB_TARGET}", near / total >= LSB_TARGET)
            dut._log.info(f"{name}: {inner / total:.2f} of the LLRs are below the clip level")
            if wrong or near / total < LSB_TARGET:
                missed.append(name)
        assert not missed, f"exactness targets missed for {missed}"
    await bounded(dut, body(), 1_000_000)


@cocotb.test()
async def test_budgeted_ber(dut):
    """Raw BER at 4 layers, 64-QAM, 20 dB and the default budget within 15% of unlimited search."""
    async def body():
        env = Env(dut)
        await env.start()
        nprb = env_int("HSD_MEASURE_BER_PRB", 10, 84)
        desc = Desc(nprb=nprb, nsym=2, layers=4, qm=6, avg=64, cap=512, alloc_num=1)
        alloc = env.make(desc, snr_db=20)
        await env.run([alloc])
        env.finish()
        budget_errors = unlimited_errors = 0
        for index, re in enumerate(alloc.res):
            llr = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
            budget_errors += sum(a != b for a, b in zip(hard_bits(llr), re.bits))
            det = model.detect(re.H, re.y, re.nv, desc.config(), node_limit=None)
            unlimited_errors += sum(a != b for a, b in zip(hard_bits(det.llr), re.bits))
        bits = desc.num_re * desc.re_bytes
        ber_budget, ber_unlimited = budget_errors / bits, unlimited_errors / bits
        met = budget_errors <= BER_MARGIN * unlimited_errors
        report(dut, f"budgeted BER over {desc.num_re} REs", f"{ber_budget:.3e}",
               f"<= 1.15 x unlimited {ber_unlimited:.3e}", met)
        assert unlimited_errors > 0 or budget_errors == 0, "no bit errors to compare against"
        assert met, f"budgeted BER {ber_budget:.3e} above 1.15 x {ber_unlimited:.3e}"
    await bounded(dut, body(), 1_000_000)
