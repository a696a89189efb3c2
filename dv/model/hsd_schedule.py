"""Cycle-approximate schedule of the engine contexts and the budget pool, for budget studies only."""
from dataclasses import dataclass

from hsd_model import TOPUP_ASK, TOPUP_MAX, Pool, asks_topup

ENGINES = 16
CONTEXTS = 4  # per engine, one turn each every CONTEXTS cycles
CYCLES_PER_RE = 4.186
ADMIT_MAX = 32  # REs between ingest and dispatch
ROB_SLOTS = 512
FINISH_MARGIN = 120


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
    grant: int = 0  # limit of the last turn
    ending: str = ""
    turns: int = 0
    accepted: int = 0
    dispatched: int = 0
    ended: int = 0
    topups: int = 0  # requests served
    asking: int = 0  # cycles with a request up
    late: int = 0  # nodes served during the last turn, returned at completion


class _Context:
    __slots__ = ("job", "index", "setup", "nodes", "grant", "limit", "trimmed", "finish_by", "state", "out")

    def __init__(self):
        self.job = None
        self.state = "free"


def _reach(ctx, slot, cycle):
    # Node count after the last whole turn before the finish-by time
    following = cycle + ((slot - cycle) % CONTEXTS or CONTEXTS)
    turns = (ctx.finish_by - following) // CONTEXTS + 1 if following <= ctx.finish_by else 0
    return ctx.nodes + max(0, turns - (ctx.setup if ctx.state == "setup" else 0))


def schedule(jobs, pool_max=1024, line_rate=CYCLES_PER_RE, topup_max=TOPUP_MAX, topup_ask=TOPUP_ASK):
    # REs arrive at the line rate unless the admission queue is full, and leave the reorder buffer in order
    pool = Pool(pool_max, topup_max)
    contexts = [[_Context() for _ in range(CONTEXTS)] for _ in range(ENGINES)]
    outcomes = [Outcome() for _ in jobs]
    waiting = []
    next_job = 0
    next_arrival = 0.0
    retired = 0
    finished = [False] * len(jobs)
    last_served = ENGINES - 1
    cycle = 0
    jobs_avg = {}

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
                pool.complete(ctx.job.avg, ctx.grant, ctx.nodes, context=(engine, slot))
                out.nodes, out.grant, out.ended = ctx.nodes, ctx.limit, cycle
                finished[ctx.index] = True
                ctx.state = "free"
                ctx.job = None
                continue
            # The turn ends the search at the grant held at its start
            ctx.limit = ctx.grant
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
                ctx.grant = pool.dispatch(job.avg, job.cap, job.layers, trim=fit, context=(engine, slot))
                ctx.limit = ctx.grant
                jobs_avg[(engine, slot)] = job.avg
                ctx.trimmed = ctx.grant < job.avg
                ctx.nodes = job.layers - 1
                ctx.setup = job.layers - 1
                ctx.state = "setup" if ctx.setup else "search"

        # One top-up per cycle, engines in turn, each engine offering its lowest asking context
        # A context that ended at its grant asks until its completion, because its last turn is still in flight.
        asking = {}
        for engine in range(ENGINES):
            for slot, ctx in enumerate(contexts[engine]):
                if ctx.state not in ("setup", "search") and not (ctx.state == "complete" and ctx.out.ending == "grant"):
                    continue
                reach = _reach(ctx, slot, cycle)
                if (not ctx.trimmed and asks_topup(ctx.job.avg, ctx.job.cap, ctx.grant, ctx.nodes, ctx.job.layers,
                                                   reach, topup_ask)
                        and (ctx.job.gate is None or ctx.job.gate(ctx.nodes))):
                    asking[engine] = (slot, ctx, reach)
                    break
        for slot, ctx, _ in asking.values():
            ctx.out.asking += 1
        if asking and pool.P > 0:
            order = sorted(asking, key=lambda e: (e <= last_served, e))
            engine = order[0]
            slot, ctx, reach = asking[engine]
            amount = pool.topup(ctx.job.cap, ctx.grant, reach - ctx.grant, context=(engine, slot))
            ctx.grant += amount
            if ctx.state == "complete":
                ctx.out.late += amount
            ctx.out.topups += 1
            last_served = engine

        # Every lent node belongs to a live context
        assert pool.B == sum(max(0, grant - jobs_avg[key]) for key, grant in pool.held.items()), cycle
        cycle += 1

    return outcomes, cycle

