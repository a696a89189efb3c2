import os

import cocotb

from hsd_env import Desc, Env, bounded
from test_latency import (ENGINE_CONTEXTS, QR_SPACING, WAITING, bound, check_cuts, check_timed, hard, log_latency,
                          searched, send_broadcast, watch_ports)

# Soft REs take the look-ahead path in the model. HSD_DESCENT=slice checks a block without the look-ahead unit.
DESCENT = os.environ.get("HSD_DESCENT", "lookahead")

ORDERS = {0: "natural", 1: "sorted", 2: "residual"}
BROADCAST_OFFSET = 400  # cycles from the first cap-512 received vector to the burst's flagged beat
RESULTS_FILE = "latency_soft.csv"  # in the run folder, written anew by every run

with open(RESULTS_FILE, "w") as results:
    results.write("layers,group,order,worst,bound\n")


def paced_span(layers, group, count=WAITING + 1):
    """Longest span of the first count burst arrivals when the stream gives one beat a cycle and QR takes a group
    at most every 16 cycles."""
    pilot = 0
    for _ in range((count - 1) // group):
        pilot += max(QR_SPACING, group + layers)
    return pilot + (count - 1) % group


def record_worst(env, alloc, name):
    """Logs the latest RE of the burst and appends its latency to the results file of the run."""
    desc = alloc.desc
    records = [record for record in env.sb.records if record.alloc is alloc and record.latency is not None]
    worst = max(records, key=lambda record: record.latency)
    late = sum(record.latency > bound(desc) for record in records)
    env.log.info(f"{name}: worst latency {worst.latency} cycles at RE {worst.index}, bound {bound(desc)}, margin "
                 f"{bound(desc) - worst.latency}; {late} of {len(records)} REs past the bound")
    with open(RESULTS_FILE, "a") as handle:
        handle.write(f"{desc.layers},{desc.group},{ORDERS[desc.order]},{worst.latency},{bound(desc)}\n")


async def smallest_cap_burst(dut, layers, group, order):
    """A burst of soft QPSK REs with AVG = CAP = L behind 72 cap-512 REs that hold every context, as in the
    smallest-cap cases of the latency module, with the burst's a priori bytes offered from its push on."""
    env = Env(dut, descent=DESCENT)
    await env.start()
    samples = {}
    env.spawn(watch_ports(env, samples))
    wide = hard(env, 1)
    burst = env.make(Desc(nprb=3, nsym=1, layers=layers, qm=2, group=group, order=order, radius=4, frac=3, clip=127,
                          avg=layers, cap=layers, alloc_num=2, soft=True), snr_db=10)
    name = f"soft cap-{layers} burst at group {group} in {ORDERS[order]} order"
    await env.submit(wide)
    await env.submit(burst)
    decoder = env.spawn(env.send_apr(burst))
    await (await send_broadcast(env, wide, burst, BROADCAST_OFFSET))
    await decoder
    await env.drain()
    env.sb.check_all()

    # Shape of the case
    cut = check_cuts(wide, ENGINE_CONTEXTS, "the broadcast")
    arrivals = [burst.rx_cycle[index] for index in range(WAITING + 1)]
    span = arrivals[-1] - arrivals[0]
    stalled = sum(sample.stalled for sample in samples.values())
    grants = sorted({burst.stat[index]["grant"] for index in searched(burst)})
    late_apr = [index for index in range(burst.desc.num_re) if burst.apr_settle[index] >= burst.rx_cycle[index]]
    env.log.info(f"{len(cut)} cap-512 REs cut; the first {len(arrivals)} burst REs arrived within {span} cycles "
                 f"(paced {paced_span(layers, group)}); grants {grants}; {stalled} stalled output cycles; "
                 f"{len(late_apr)} REs with a priori bytes in or after their received vector")
    log_latency(env, wide, "cap-512 allocation")
    record_worst(env, burst, name)
    env.finish()

    assert not late_apr, f"a priori bytes of REs {late_apr[:8]} came in after their received vectors"
    assert stalled == 0, f"an output stalled in {stalled} cycles"
    assert span <= paced_span(layers, group), f"the burst took {span} cycles to arrive"
    assert grants == [layers], f"burst grants {grants}, the cap {layers} expected"
    check_timed(env, [wide, burst])


def smallest_cap_case(layers, group, order):
    async def case(dut):
        await bounded(dut, smallest_cap_burst(dut, layers, group, order), 60_000)
    case.__doc__ = (f"Soft burst at L = C = {layers}, group {group}, {ORDERS[order]} order, behind 64 busy contexts "
                    f"that its cap broadcast cuts. Every RE within 4 C + 200 cycles of its later last beat.")
    return cocotb.test(name=f"test_soft_cap{layers}_group{group}_{ORDERS[order]}")(case)


for _layers in (2, 3, 4):
    for _group in (4, 6, 12):
        for _order in ORDERS:
            globals()[f"test_soft_cap{_layers}_group{_group}_{ORDERS[_order]}"] = \
                smallest_cap_case(_layers, _group, _order)
