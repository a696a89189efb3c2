"""Cycle-approximate schedule of the engine contexts and the budget pool, for budget studies only."""
from dataclasses import dataclass

from hsd_model import Pool, asks_topup

ENGINES = 16
CONTEXTS = 4  # per engine, one turn each every CONTEXTS cycles
CYCLES_PER_RE = 4.186
ADMIT_MAX = 32  # REs between ingest and dispatch
ROB_SLOTS = 512
FINISH_MARGIN = 128


@dataclass
class Job:
    layers: int
    avg: int
    cap: int
    done_at: int = None  # node count at which the tree is exhausted, None past the cap
    gate: object = None  # gate(nodes): whether a context may ask for a top-up with this many nodes counted


@dataclass
class Outcome:
    nodes: int = 0
    grant: int = 0
    ending: str = ""
    turns: int = 0
    accepted: int = 0
    dispatched: int = 0
    ended: int = 0


class _Context:
    __slots__ = ("job", "index", "setup", "nodes", "grant", "trimmed", "finish_by", "state", "out")

    def __init__(self):
        self.job = None
        self.state = "free"


def schedule(jobs, pool_max=1024, line_rate=CYCLES_PER_RE):
    # REs arrive at the line rate unless the admission queue is full, and leave the reorder buffer in order
    pool = Pool(pool_max)
    contexts = [[_Context() for _ in range(CONTEXTS)] for _ in range(ENGINES)]
    outcomes = [Outcome() for _ in jobs]
    waiting = []
    next_job = 0
    next_arrival = 0.0
    retired = 0
    finished = [False] * len(jobs)
    last_served = ENGINES - 1
    cycle = 0

    while retired < len(jobs):
        # Arrivals
        if next_job < len(jobs) and cycle >= next_arrival and len(waiting) < ADMIT_MAX:
            outcomes[next_job].accepted = cycle
            waiting.append(next_job)
            next_job += 1
            next_arrival += line_rate

        # Turns of one context per engine, completions first
        slot = cycle % CONTEXTS
        for engine in range(ENGINES):
            ctx = contexts[engine][slot]
            if ctx.state == "free":
                continue
            out = ctx.out
            out.turns += 1
            if ctx.state == "setup":
                ctx.setup -= 1
                if ctx.setup == 0:
                    ctx.state = "search"
                continue
            if ctx.state == "search" and cycle > ctx.finish_by:
                out.ending = "cut"
                ctx.state = "complete"
            if ctx.state == "complete":
                pool.complete(ctx.job.avg, ctx.grant, ctx.nodes)
                out.nodes, out.grant, out.ended = ctx.nodes, ctx.grant, cycle
                finished[ctx.index] = True
                ctx.state = "free"
                ctx.job = None
                continue
            ctx.nodes += 1
            if ctx.job.done_at is not None and ctx.nodes == ctx.job.done_at:
                out.ending = "done"
                ctx.state = "complete"
            elif ctx.nodes == ctx.grant:
                out.ending = "grant"
                ctx.state = "complete"

        while retired < len(jobs) and finished[retired]:
            retired += 1

        # Dispatch of one RE to the free context whose turn comes first
        if waiting and waiting[0] < retired + ROB_SLOTS:
            best = None
            for wait in range(1, CONTEXTS + 1):
                slot = (cycle + wait) % CONTEXTS
                free = [engine for engine in range(ENGINES) if contexts[engine][slot].state == "free"]
                if free:
                    best = (free[0], slot, cycle + wait)
                    break
            if best is not None:
                index = waiting.pop(0)
                job = jobs[index]
                engine, slot, first_turn = best
                ctx = contexts[engine][slot]
                out = outcomes[index]
                out.dispatched = cycle
                ctx.job, ctx.index, ctx.out = job, index, out
                ctx.finish_by = out.accepted + 4 * job.cap + FINISH_MARGIN
                fit = (ctx.finish_by - first_turn) // CONTEXTS + 1
                ctx.grant = pool.dispatch(job.avg, job.cap, job.layers, trim=fit)
                ctx.trimmed = ctx.grant < job.avg
                ctx.nodes = job.layers - 1
                ctx.setup = job.layers - 1
                ctx.state = "setup" if ctx.setup else "search"

        # One top-up per cycle, engines in turn, each engine offering its lowest asking context
        asking = {}
        for engine in range(ENGINES):
            for ctx in contexts[engine]:
                if (ctx.state in ("setup", "search") and not ctx.trimmed
                        and asks_topup(ctx.job.avg, ctx.job.cap, ctx.grant, ctx.nodes)
                        and (ctx.job.gate is None or ctx.job.gate(ctx.nodes))):
                    asking[engine] = ctx
                    break
        if asking and pool.P > 0:
            order = sorted(asking, key=lambda e: (e <= last_served, e))
            engine = order[0]
            ctx = asking[engine]
            ctx.grant += pool.topup(ctx.job.cap, ctx.grant)
            last_served = engine
        cycle += 1

    return outcomes, cycle

