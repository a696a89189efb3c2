import os
from dataclasses import replace

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import hsd_model as model
import soft_model
from hsd_env import APR_MI, RECOMMENDED, ROB_SLOTS, Desc, Env, decode_nv, detect, hard_bits, now

CYCLES_PER_RE_TARGET = 4.19
LSB_TARGET = 0.99
BER_MARGIN = 1.15

# Sizes of the requirements' measurements
FULL = dict(throughput_prb=52, exact_prb=20, ber_prb=84)
REDUCED = dict(throughput_prb=12, exact_prb=2, ber_prb=16)

SNRS = (10, 20, 30)
GROUPS = (4, 12)
BER_GROUPS = (4, 6, 12)
EXACT_PLAN = [(4, 4, 8), (2, 6, 14), (2, 8, 20)]  # layers, Qm, SNR

_throughput_cache = {}

# Stages of an RE's path, timed from the handshakes inside the top level
WAIT_STAGES = ("ingest and QR", "rotation", "dispatch", "search", "reorder and egress")


class WaitMonitor:
    """Cycle of each RE's handshake out of ingest, into and out of the dispatcher and into the reorder buffer.
    REs pass the first three in order; the reorder write is matched by slot."""

    def __init__(self, dut):
        self.dut = dut
        self.staged, self.taken, self.loaded = [], [], []
        self.written = {}
        self.slot_uses = {}
        self.running = True
        self.slot_shift = len(dut.llr_rob_rec.value) - (ROB_SLOTS.bit_length() - 1)

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            cycle = now()
            if int(dut.ingest_rotate_valid.value) and int(dut.rotate_ingest_ready.value):
                self.staged.append(cycle)
            if int(dut.rotate_dispatch_valid.value) and int(dut.dispatch_rotate_ready.value):
                self.taken.append(cycle)
            if int(dut.dispatch_engine_load_valid.value) or (
                    int(dut.dispatch_llr_erase_valid.value) and int(dut.llr_dispatch_erase_ready.value)):
                self.loaded.append(cycle)
            if int(dut.llr_rob_valid.value):
                slot = int(dut.llr_rob_rec.value) >> self.slot_shift
                uses = self.slot_uses.get(slot, 0)
                self.slot_uses[slot] = uses + 1
                self.written[slot + ROB_SLOTS * uses] = cycle

    def waits(self, records):
        """Per RE in stream order, the cycles spent in each stage, its latency and its node count."""
        rows = []
        for number, record in enumerate(records):
            rx = record.alloc.rx_cycle[record.index]
            marks = (rx, self.staged[number], self.taken[number], self.loaded[number], self.written[number],
                     rx + record.latency)
            rows.append(([b - a for a, b in zip(marks, marks[1:])], record.latency, record.stat["nodes"]))
        return rows


def log_waits(dut, group, snr, rows):
    stages = np.array([row[0] for row in rows])
    means = " / ".join(f"{value:.0f}" for value in stages.mean(axis=0))
    highs = " / ".join(f"{value:.0f}" for value in stages.max(axis=0))
    worst = max(rows, key=lambda row: row[1])
    worst_text = " / ".join(str(value) for value in worst[0])
    dut._log.info(f"waits, group {group}, {snr} dB ({', '.join(WAIT_STAGES)}): mean {means}, highest {highs}; "
                  f"worst RE {worst[1]} cycles as {worst_text}; nodes per RE mean "
                  f"{np.mean([row[2] for row in rows]):.1f}, highest {max(row[2] for row in rows)}")


def size_note(nprb, full_prb):
    return "full size" if nprb >= full_prb else f"REDUCED size, {nprb} of {full_prb} PRBs"


def report(dut, name, value, target, met, note):
    dut._log.info(f"{name}: {value} (target {target}) {'met' if met else 'MISSED'} [{note}]")


async def throughput_runs(dut, nprb):
    """Four back-to-back copies of a two-symbol allocation at 4 layers, 256-QAM and the recommended settings,
    for each group size and SNR, with the source always valid and the sinks always ready."""
    if nprb in _throughput_cache:
        return _throughput_cache[nprb]
    runs = []
    for group in GROUPS:
        for snr in SNRS:
            env = Env(dut)
            await env.start()
            env.sb.check_latency = False
            monitor = None
            if os.environ.get("HSD_MEASURE_WAITS") == "1":
                monitor = WaitMonitor(dut)
                cocotb.start_soon(monitor.run())
            copies = [env.make(Desc(nprb=nprb, nsym=2, layers=4, qm=8, group=group, alloc_num=index, **RECOMMENDED),
                               snr_db=snr) for index in range(4)]
            await env.run(copies)
            env.finish()
            if monitor is not None:
                monitor.running = False
                log_waits(dut, group, snr, monitor.waits(env.sb.records))
            per_copy = copies[0].desc.num_re
            sustained = (copies[3].first_cycle - copies[1].first_cycle) / (2 * per_copy)
            first_copy = (copies[0].llr_cycles[-1] - copies[0].first_cycle) / per_copy
            latencies = [record.latency for record in env.sb.records]
            assert None not in latencies, "an RE without a latency"
            runs.append(dict(group=group, snr=snr, sustained=sustained, first_copy=first_copy, latency=max(latencies),
                             bound=4 * copies[0].desc.cap + 200))
    _throughput_cache[nprb] = runs
    return runs


async def check_throughput(dut, nprb):
    note = size_note(nprb, FULL["throughput_prb"])
    missed = []
    for run in await throughput_runs(dut, nprb):
        met = run["sustained"] <= CYCLES_PER_RE_TARGET
        report(dut, f"cycles per RE, group {run['group']}, {run['snr']} dB", f"{run['sustained']:.3f}",
               f"<= {CYCLES_PER_RE_TARGET}", met, note)
        dut._log.info(f"first of the four copies, first input beat to last LLR beat: {run['first_copy']:.3f} "
                      f"cycles per RE, with the next copy's REs behind it")
        if not met:
            missed.append((run["group"], run["snr"], round(run["sustained"], 3)))
    assert not missed, f"throughput target missed at {missed} ({note})"


async def one_allocation_runs(dut, nprb):
    """One two-symbol allocation at 4 layers, 256-QAM and the recommended settings, with nothing before or behind
    it, for each group size and SNR. The source is always valid and the sinks always ready."""
    runs = []
    for group in GROUPS:
        for snr in SNRS:
            env = Env(dut)
            await env.start()
            env.sb.check_latency = False
            alloc = env.make(Desc(nprb=nprb, nsym=2, layers=4, qm=8, group=group, alloc_num=0, **RECOMMENDED),
                             snr_db=snr)
            await env.run([alloc])
            env.finish()
            cycles = alloc.llr_cycles[-1] - alloc.first_cycle
            runs.append(dict(group=group, snr=snr, cycles=cycles, per_re=cycles / alloc.desc.num_re))
    return runs


async def check_one_allocation(dut, nprb):
    """Cycles from the first input beat to the last LLR beat of one allocation, per RE."""
    note = size_note(nprb, FULL["throughput_prb"])
    missed = []
    for run in await one_allocation_runs(dut, nprb):
        met = run["per_re"] <= CYCLES_PER_RE_TARGET
        report(dut, f"one allocation, cycles per RE, group {run['group']}, {run['snr']} dB",
               f"{run['per_re']:.3f} ({run['cycles']} cycles)", f"<= {CYCLES_PER_RE_TARGET}", met, note)
        if not met:
            missed.append((run["group"], run["snr"], round(run["per_re"], 3)))
    assert not missed, f"one-allocation throughput target missed at {missed} ({note})"


async def check_latency(dut, nprb):
    note = size_note(nprb, FULL["throughput_prb"])
    missed = []
    for run in await throughput_runs(dut, nprb):
        met = run["latency"] <= run["bound"]
        report(dut, f"worst latency, group {run['group']}, {run['snr']} dB", f"{run['latency']} cycles",
               f"<= {run['bound']}", met, note)
        if not met:
            missed.append((run["group"], run["snr"], run["latency"]))
    assert not missed, f"latency target missed at {missed} ({note})"


async def check_exactness(dut, nprb):
    """Unlimited search with radius 0: hard decisions equal exhaustive ML on every RE, and 99% of LLRs are within
    one LSB of floating-point max-log."""
    note = size_note(nprb, FULL["exact_prb"])
    env = Env(dut)
    await env.start()
    settings = dict(RECOMMENDED, radius=model.RADIUS_NONE)
    allocs = [env.make(Desc(nprb=nprb, nsym=2, layers=layers, qm=qm, unlimited=True, alloc_num=index, **settings),
                       snr_db=snr) for index, (layers, qm, snr) in enumerate(EXACT_PLAN)]
    await env.run(allocs)
    env.finish()
    missed = []
    for alloc in allocs:
        desc = alloc.desc
        wrong = near = total = inner = 0
        for index, re_rec in enumerate(alloc.res):
            llr = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
            exact = model.maxlog_float(re_rec.H, re_rec.y, decode_nv(re_rec.nv), desc.qm, desc.layers)
            ml = model.ml_exhaustive(re_rec.H, re_rec.y, desc.qm, desc.layers)
            for bit, value in enumerate(llr):
                tie = abs(exact[bit]) < 1e-9
                if value == 0 and not tie or value != 0 and hard_bits([value])[0] != ml[bit]:
                    wrong += 1
            expected = np.clip(exact * (1 << desc.frac), -desc.clip, desc.clip)
            error = np.abs(np.array(llr) - expected)
            near += int((error <= 1).sum())
            inner += int((np.abs(expected) < desc.clip).sum())
            total += len(llr)
        name = f"{desc.layers} layers, Qm {desc.qm}, {desc.num_re} REs"
        report(dut, f"{name}: bits off the exhaustive ML point", wrong, "0", wrong == 0, note)
        report(dut, f"{name}: LLRs within one LSB of max-log", f"{near / total:.4f}", f">= {LSB_TARGET}",
               near / total >= LSB_TARGET, note)
        dut._log.info(f"{name}: {inner / total:.2f} of the LLRs are below the clip level")
        if wrong or near / total < LSB_TARGET:
            missed.append(name)
    assert not missed, f"exactness targets missed for {missed} ({note})"


def ml_found_at(res, layers):
    # Node count at the leaf that set the final ML point
    nodes, best, found = layers - 1, None, layers
    for turn in res.trace:
        nodes += 1
        if turn.rule == "leaf" and (best is None or turn.ped < best):
            best, found = turn.ped, nodes
    return found


def ber_ratio(budget_errors, unlimited_errors):
    if unlimited_errors:
        return budget_errors / unlimited_errors
    return 0.0 if budget_errors == 0 else float("inf")


def log_ber_draw(dut, seed, mode, desc, budget_errors, unlimited_errors, extra=""):
    """One line per draw, so the draws of many runs can be pooled by their error counts."""
    bits = desc.num_re * desc.re_bytes
    ratio = ber_ratio(budget_errors, unlimited_errors)
    dut._log.info(f"BER DRAW seed={seed} mode={mode} group={desc.group} prb={desc.nprb} "
                  f"budget_errors={budget_errors} unlimited_errors={unlimited_errors} bits={bits} "
                  f"ratio={ratio:.4f}{extra}")


async def check_budgeted_ber(dut, nprb, group=4):
    """Raw BER at 4 layers, 64-QAM, 20 dB and budget 64 at most 1.15 times that of the same REs searched without
    a limit, which the model gives."""
    assert group in BER_GROUPS and (12 * nprb) % group == 0, f"no whole groups of {group} in {nprb} PRBs"
    note = size_note(nprb, FULL["ber_prb"])
    env = Env(dut)
    await env.start()
    desc = Desc(nprb=nprb, nsym=2, layers=4, qm=6, group=group, alloc_num=1, **RECOMMENDED)
    alloc = env.make(desc, snr_db=20)
    await env.run([alloc])
    env.finish()
    unlimited = replace(desc, unlimited=True)
    budget_errors = unlimited_errors = 0
    unlimited_nodes, ml_nodes, differ = [], [], 0
    for index, re_rec in enumerate(alloc.res):
        llr = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
        budget_errors += sum(a != b for a, b in zip(hard_bits(llr), re_rec.bits))
        det = detect(unlimited, alloc.used[index], alloc.pilot(index))
        unlimited_errors += sum(a != b for a, b in zip(hard_bits(det.llr), re_rec.bits))
        differ += hard_bits(llr) != hard_bits(det.llr)
        unlimited_nodes.append(det.res.nodes)
        ml_nodes.append(ml_found_at(det.res, desc.layers))
    bits = desc.num_re * desc.re_bytes

    # Node statistics of the unlimited search behind the comparison
    within = sum(n <= desc.avg for n in ml_nodes) / len(ml_nodes)
    dut._log.info(f"unlimited search nodes per RE: mean {np.mean(unlimited_nodes):.0f}, median "
                  f"{np.median(unlimited_nodes):.0f}, 90th percentile {np.percentile(unlimited_nodes, 90):.0f}")
    dut._log.info(f"unlimited search reaches its final ML point within {desc.avg} nodes on {within:.3f} of "
                  f"the REs; 90th / 99th percentile {np.percentile(ml_nodes, 90):.0f} / "
                  f"{np.percentile(ml_nodes, 99):.0f} nodes")
    dut._log.info(f"budgeted hard decisions differ from unlimited on {differ} of {desc.num_re} REs")
    ber_budget, ber_unlimited = budget_errors / bits, unlimited_errors / bits
    ratio = ber_ratio(budget_errors, unlimited_errors)
    met = budget_errors <= BER_MARGIN * unlimited_errors
    report(dut, f"budgeted BER, group {group}, seed {env.seed}, over {desc.num_re} REs", f"{ber_budget:.3e}",
           f"<= {BER_MARGIN} x unlimited {ber_unlimited:.3e}", met, note)
    report(dut, f"budgeted BER ratio, group {group}, seed {env.seed}", f"{ratio:.3f}", f"<= {BER_MARGIN}", met, note)
    log_ber_draw(dut, env.seed, "hard", desc, budget_errors, unlimited_errors)
    assert unlimited_errors > 0, "no bit errors of unlimited search to compare against"
    assert met, (f"budgeted BER {ber_budget:.3e} above {BER_MARGIN} x {ber_unlimited:.3e}, {ratio:.3f} x, group "
                 f"{group}, seed {env.seed} ({note})")


# SOFT INPUT
# Settings of the soft runs, with a priori LLRs at mutual information 0.5 from the model's generator
SOFT = dict(soft=True, apr_frac=3)

_soft_throughput_cache = {}


async def soft_throughput_runs(dut, nprb):
    """The throughput runs with soft input on. Both input streams are always valid and the sinks always ready."""
    if nprb in _soft_throughput_cache:
        return _soft_throughput_cache[nprb]
    runs = []
    for group in GROUPS:
        for snr in SNRS:
            env = Env(dut)
            await env.start()
            env.need_apr()
            copies = [env.make(Desc(nprb=nprb, nsym=2, layers=4, qm=8, group=group, alloc_num=index,
                                    **RECOMMENDED, **SOFT), snr_db=snr, mi=APR_MI) for index in range(4)]
            await env.run(copies)
            env.finish()
            per_copy = copies[0].desc.num_re
            sustained = (copies[3].first_cycle - copies[1].first_cycle) / (2 * per_copy)
            latencies = [record.latency for record in env.sb.records]
            assert None not in latencies, "an RE without a latency"
            runs.append(dict(group=group, snr=snr, sustained=sustained, latency=max(latencies),
                             bound=4 * copies[0].desc.cap + 200, checked=env.sb.latency_checked))
    _soft_throughput_cache[nprb] = runs
    return runs


async def check_soft_throughput(dut, nprb):
    note = size_note(nprb, FULL["throughput_prb"])
    missed = []
    for run in await soft_throughput_runs(dut, nprb):
        met = run["sustained"] <= CYCLES_PER_RE_TARGET
        report(dut, f"soft input, cycles per RE, group {run['group']}, {run['snr']} dB", f"{run['sustained']:.3f}",
               f"<= {CYCLES_PER_RE_TARGET}", met, note)
        if not met:
            missed.append((run["group"], run["snr"], round(run["sustained"], 3)))
    assert not missed, f"soft input throughput target missed at {missed} ({note})"


async def check_soft_latency(dut, nprb):
    """Latency from the later of an RE's own last beats on the two streams and the last a priori beat of every RE
    ahead of it, which the scoreboard takes as the RE's arrival."""
    note = size_note(nprb, FULL["throughput_prb"])
    missed = []
    for run in await soft_throughput_runs(dut, nprb):
        met = run["latency"] <= run["bound"]
        report(dut, f"soft input, worst latency, group {run['group']}, {run['snr']} dB, {run['checked']} REs",
               f"{run['latency']} cycles", f"<= {run['bound']}", met, note)
        if not met:
            missed.append((run["group"], run["snr"], run["latency"]))
    assert not missed, f"soft input latency target missed at {missed} ({note})"


def natural_apriori(la, apr_frac):
    return np.array([max(-127, value) for value in la], dtype=float) / (1 << apr_frac)


def posterior_points(qr, rot, qm, la, frac_a, cost_width=None):
    """Every lattice point of a soft RE in the integer metric with the a priori costs, from the QR and rotation of
    its quantized inputs. Returns the smallest metric and the points that reach it, as bits in LLR stream order.
    With cost_width the symbol cost of every level above the leaf wraps modulo 2^cost_width."""
    size = qr.layers
    amps = np.array(model.amplitudes(qm), dtype=np.int64)
    side = len(amps)
    unit = rot.nv_m << (rot.nv_e + 2 * qr.sh)
    shift = 16 + frac_a
    by_level = [max(-127, value) for value in model.to_levels(qr, list(la), qm)]
    costs = [min((1 << 24) - 1, (abs(value) * unit + (1 << (shift - 1))) >> shift) for value in by_level]
    labels = np.array([model.symbol_bits(qm, amp, amp)[0::2] for amp in model.amplitudes(qm)], dtype=np.int64)

    # Points as level-indexed amplitude columns, grown from the top level down
    t_sym = np.zeros((1, size), dtype=np.int64)
    u_sym = np.zeros((1, size), dtype=np.int64)
    metric = np.zeros(1, dtype=np.int64)
    for k in range(size - 1, -1, -1):
        e_re = np.full(len(metric), rot.yh[k][0], dtype=np.int64)
        e_im = np.full(len(metric), rot.yh[k][1], dtype=np.int64)
        for j in range(k + 1, size):
            r_re, r_im = qr.R[k][j]
            e_re -= r_re * t_sym[:, j] - r_im * u_sym[:, j]
            e_im -= r_re * u_sym[:, j] + r_im * t_sym[:, j]
        r = qr.R[k][k][0]
        cost_t = np.zeros(side, dtype=np.int64)
        cost_u = np.zeros(side, dtype=np.int64)
        for q in range(qm):
            bit = k * qm + q
            against = labels[:, q // 2] != (1 if by_level[bit] < 0 else 0)
            (cost_t if q % 2 == 0 else cost_u)[against] += costs[bit]
        dist_t = (e_re[:, None] - r * amps[None, :]) ** 2 >> 16
        dist_u = (e_im[:, None] - r * amps[None, :]) ** 2 >> 16
        symbol = cost_t[:, None] + cost_u[None, :]
        if cost_width is not None and k > 0:
            symbol = symbol % (1 << cost_width)
        step = dist_t[:, :, None] + dist_u[:, None, :] + symbol[None, :, :]
        metric = (metric[:, None, None] + step).reshape(-1)
        t_sym = np.repeat(t_sym, side * side, axis=0)
        u_sym = np.repeat(u_sym, side * side, axis=0)
        t_sym[:, k] = np.tile(np.repeat(amps, side), len(metric) // (side * side))
        u_sym[:, k] = np.tile(np.tile(amps, side), len(metric) // (side * side))
    metric = np.minimum(model.DMAX, metric)
    best = metric.min()
    points = []
    for row in np.flatnonzero(metric == best):
        bits = []
        for k in range(size):
            bits += model.symbol_bits(qm, int(t_sym[row, k]), int(u_sym[row, k]))
        points.append(model.from_levels(qr, bits, qm))
    return int(best), points


async def check_soft_exactness(dut, nprb):
    """Unlimited search with radius 0 and a posteriori output: hard decisions equal the exhaustive max-log a
    posteriori point of the quantized inputs and a priori costs on every RE, and 99% of the LLRs are within one LSB
    of floating-point max-log with a priori."""
    note = size_note(nprb, FULL["exact_prb"])
    env = Env(dut)
    await env.start()
    env.need_apr()
    settings = dict(RECOMMENDED, radius=model.RADIUS_NONE)
    allocs = [env.make(Desc(nprb=nprb, nsym=2, layers=layers, qm=qm, unlimited=True, alloc_num=index, post=True,
                            **settings, **SOFT), snr_db=snr, mi=APR_MI)
              for index, (layers, qm, snr) in enumerate(EXACT_PLAN)]
    await env.run(allocs)
    env.finish()
    records = {(id(record.alloc), record.index): record for record in env.sb.records}
    missed = []
    for alloc in allocs:
        desc = alloc.desc
        wrong = near = total = 0
        for index, re_rec in enumerate(alloc.res):
            llr = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
            hard = status_bits(alloc.stat[index], desc.re_bytes)

            # Hard decisions against every point of smallest integer metric; a zero LLR passes only on a tie
            det = records[(id(alloc), index)].det
            assert det is not None, f"RE {index} of allocation {alloc.tag} was not replayed"
            _, points = posterior_points(det.qr, det.rot, desc.qm, alloc.apr_taken[index], desc.apr_frac)
            closest = min(points, key=lambda point: sum(a != b for a, b in zip(point, hard)))
            for bit, value in enumerate(llr):
                tie = any(point[bit] != closest[bit] for point in points)
                if hard[bit] != closest[bit] or value == 0 and not tie or value != 0 and (value < 0) != hard[bit]:
                    wrong += 1

            # LLRs against floating-point max-log with the same a priori LLRs
            exact = soft_model.maxlog_apriori_float(re_rec.H, re_rec.y, decode_nv(re_rec.nv), desc.qm, desc.layers,
                                                    natural_apriori(alloc.la[index], desc.apr_frac))
            expected = np.clip(exact * (1 << desc.frac), -desc.clip, desc.clip)
            near += int((np.abs(np.array(llr) - expected) <= 1).sum())
            total += len(llr)
        name = f"soft input, {desc.layers} layers, Qm {desc.qm}, {desc.num_re} REs"
        report(dut, f"{name}: bits off the exhaustive a posteriori point", wrong, "0", wrong == 0, note)
        report(dut, f"{name}: a posteriori LLRs within one LSB of max-log", f"{near / total:.4f}",
               f">= {LSB_TARGET}", near / total >= LSB_TARGET, note)
        if wrong or near / total < LSB_TARGET:
            missed.append(name)
    assert not missed, f"soft input exactness targets missed for {missed} ({note})"


def status_bits(stat, count):
    return [(stat["hard"] >> bit) & 1 for bit in range(count)]


async def check_soft_ber(dut, nprb, group=4):
    """A posteriori raw BER at 4 layers, 64-QAM, 20 dB and budget 64 with soft input, at most 1.15 times that of the
    same REs and a priori LLRs searched without a limit in the model. The extrinsic mutual information of both is
    reported."""
    assert group in BER_GROUPS and (12 * nprb) % group == 0, f"no whole groups of {group} in {nprb} PRBs"
    note = size_note(nprb, FULL["ber_prb"])
    env = Env(dut)
    await env.start()
    env.need_apr()
    desc = Desc(nprb=nprb, nsym=2, layers=4, qm=6, group=group, alloc_num=1, **RECOMMENDED, **SOFT)
    alloc = env.make(desc, snr_db=20, mi=APR_MI)
    await env.run([alloc])
    env.finish()
    unlimited = replace(desc, unlimited=True)
    budget_errors = unlimited_errors = 0
    budget_llr, unlimited_llr, sent = [], [], []
    for index, re_rec in enumerate(alloc.res):
        llr = alloc.llr[index * desc.re_bytes:(index + 1) * desc.re_bytes]
        hard = status_bits(alloc.stat[index], desc.re_bytes)
        budget_errors += sum(a != b for a, b in zip(hard, re_rec.bits))
        det = detect(unlimited, alloc.used[index], alloc.pilot(index), la=alloc.la[index])
        unlimited_errors += sum(a != b for a, b in zip(det.hard, re_rec.bits))
        budget_llr += llr
        unlimited_llr += list(det.llr)
        sent += re_rec.bits
    bits = desc.num_re * desc.re_bytes
    scale = 1 << desc.frac
    mi_budget = soft_model.mutual_information(np.array(budget_llr) / scale, sent)
    mi_unlimited = soft_model.mutual_information(np.array(unlimited_llr) / scale, sent)
    ber_budget, ber_unlimited = budget_errors / bits, unlimited_errors / bits
    ratio = ber_ratio(budget_errors, unlimited_errors)
    met = budget_errors <= BER_MARGIN * unlimited_errors
    report(dut, f"soft input, budgeted a posteriori BER, group {group}, seed {env.seed}, over {desc.num_re} REs",
           f"{ber_budget:.3e}", f"<= {BER_MARGIN} x unlimited {ber_unlimited:.3e}", met, note)
    report(dut, f"soft input, budgeted a posteriori BER ratio, group {group}, seed {env.seed}", f"{ratio:.3f}",
           f"<= {BER_MARGIN}", met, note)
    report(dut, f"soft input, extrinsic mutual information, group {group}, seed {env.seed}",
           f"{mi_budget:.4f} budgeted, {mi_unlimited:.4f} unlimited", f"reported, a priori {APR_MI}", True, note)
    log_ber_draw(dut, env.seed, "soft", desc, budget_errors, unlimited_errors,
                 f" mi_budget={mi_budget:.4f} mi_unlimited={mi_unlimited:.4f}")
    assert unlimited_errors > 0, "no bit errors of unlimited search to compare against"
    assert met, (f"soft input budgeted BER {ber_budget:.3e} above {BER_MARGIN} x {ber_unlimited:.3e}, {ratio:.3f} x, "
                 f"group {group}, seed {env.seed} ({note})")
