import cocotb
from cocotb.triggers import FallingEdge

import hsd_model as model
from hsd_env import (REG_CAP_COUNT, REG_CUT_COUNT, REG_EXH_COUNT, REG_NODES_LO, REG_RE_COUNT, REG_TAIL_COUNT,
                     ROB_SLOTS, ZERO_PILOT, Desc, Env, bounded, detect, encode_nv, env_int, now, reorder_stall)

# Per rank: AVG, CAP and per modulation the SNR at which most REs pass AVG. Every 4-layer allocation is followed
# by a rank-1 one whose cap broadcast lowers C', and a cap of 16 there would leave the 4-layer REs too few turns
# before their finish-by time to pass A, so rank 1 takes cap 32.
RANK_BUDGET = {1: (2, 32), 2: (4, 32), 3: (8, 64), 4: (16, 96)}
MODULATION_SNR = {2: 6, 4: 10, 6: 14, 8: 18}
GROUPS = (4, 6, 12)
NODE_W = 18


def tails(alloc):
    return sum(stat["tail"] for stat in alloc.stat)


def scrambled(env):
    return lambda index, re_rec: env.source.scramble(re_rec)


# BIT-TRUE SWEEP
@cocotb.test()
async def test_budget_modes(dut):
    """Every radius code against every order mode, budgeted, with rank and modulation stepping through all 16
    pairs, at SNRs where REs pass AVG. Each RE is checked bit-true, with TAIL, and the counters at the end."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_pool_rules = True
        nprb = env_int("HSD_BUDGET_PRB", 1, 2)
        allocs = []
        for index in range(24):
            radius, order = divmod(index, 3)
            layers = 1 + index % 4
            qm = 2 + 2 * (index // 4 % 4)
            avg, cap = RANK_BUDGET[layers]
            desc = Desc(nprb=nprb, layers=layers, qm=qm, group=GROUPS[index % 3], order=order, radius=radius,
                        frac=index % 4, clip=127 - 4 * radius, avg=avg, cap=cap, alloc_num=index)
            allocs.append(env.make(desc, snr_db=MODULATION_SNR[qm]))
        env.spawn(env.pool_watch(150))
        await env.run(allocs)
        env.finish()
        await env.check_counters()
        await env.check_pool_idle()

        # Every allocation of two layers or more must have searched in its tail
        counts = [(a.desc.layers, a.desc.qm, a.desc.radius, a.desc.order, tails(a)) for a in allocs]
        dut._log.info(f"REs with TAIL per (layers, Qm, radius, order): {counts}")
        missing = [c[:4] for c in counts if c[0] > 1 and not c[4]]
        assert not missing, f"no RE entered its tail in {missing}"
        ended = {(s["done"], s["exh"], s["cut"]) for a in allocs for s in a.stat if s["tail"]}
        dut._log.info(f"endings (DONE, EXH, CUT) seen with TAIL: {sorted(ended)}")
        assert (1, 0, 0) in ended and (0, 1, 0) in ended, "TAIL was not seen with both DONE and EXH"
    await bounded(dut, body(), 300_000)


# REORDER BUFFER FULL
@cocotb.test()
async def test_tail_reorder_full(dut):
    """A held sink fills the reorder buffer while two-layer REs search in their tail, then everything drains."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_pool_rules = True
        desc = Desc(nprb=env_int("HSD_FLOW_PRB", 50, 100), layers=2, qm=2, group=12, radius=4, avg=4, cap=64,
                    alloc_num=7)
        alloc = env.make(desc, snr_db=4)
        held = await reorder_stall(env, alloc)
        env.finish()
        await env.check_counters()
        await env.check_pool_idle()
        late = sum(stat["tail"] for stat in alloc.stat[ROB_SLOTS - 64:held])
        dut._log.info(f"{tails(alloc)} REs with TAIL, {late} of them among the last 64 before the stall")
        assert late, "no RE searched in its tail while the reorder buffer filled"
    await bounded(dut, body(), 300_000)


# TAIL RULE REVIEW
async def topups_in_last_turn(env, events):
    """Appends (cycle, engine, context) for every context that ends its search holding a top-up served during its
    last turn. No port shows the grant with every top-up, so each engine's top-up unit is read by hierarchy."""
    dut = env.dut
    units = [engine.u_engine.u_topup for engine in dut.g_engine]
    mask = (1 << NODE_W) - 1
    while True:
        await FallingEdge(dut.clk)
        for number, unit in enumerate(units):
            ending = int(unit.engine_topup_ending.value)
            if not ending:
                continue
            held = int(unit.engine_topup_grant.value)
            turn = int(unit.topup_engine_turn_grant.value)
            for context in range(ending.bit_length()):
                shift = context * NODE_W
                if ending >> context & 1 and (held >> shift & mask) > (turn >> shift & mask):
                    events.append((now(), number, context))


@cocotb.test()
async def test_topup_at_completion(dut):
    """TR1: with A = L every RE asks for a top-up from dispatch, so serves meet first turns and completions.
    The pool must be whole once the block is idle, and every GRANT must follow the pool rules. Top-ups served
    during the turn that ends a search are seen by hierarchy in the engines' top-up units."""
    async def body():
        env = Env(dut)
        await env.start(pool_max=512)
        env.sb.check_pool_rules = True
        nprb = env_int("HSD_BUDGET_PRB", 2, 4)
        allocs = []
        for index, (layers, qm, snr) in enumerate([(4, 4, 20), (2, 6, 14), (3, 2, 6), (4, 8, 24), (2, 2, 4),
                                                   (3, 4, 12)]):
            desc = Desc(nprb=nprb, nsym=2, layers=layers, qm=qm, group=4, radius=index % 8, avg=layers, cap=512,
                        alloc_num=40 + index)
            allocs.append(env.make(desc, snr_db=snr))
        env.spawn(env.pool_watch(16))
        late = []
        env.spawn(topups_in_last_turn(env, late))
        await env.run(allocs)
        env.finish()
        await env.check_counters()
        await env.check_pool_idle()

        stats = [s for a in allocs for s in a.stat]
        raised = sum(s["grant"] > a.desc.avg for a in allocs for s in a.stat)
        first_only = sum(s["exh"] and s["nodes"] == a.desc.avg for a in allocs for s in a.stat)
        dut._log.info(f"{len(stats)} REs, {sum(s['tail'] for s in stats)} with TAIL, {raised} with a grant past "
                      f"AVG, {first_only} ended by the grant after the first leaf, "
                      f"{len(env.pool_reads)} pool reads, {len(late)} endings with a top-up served in the last turn")
        assert sum(s["tail"] for s in stats), "no top-up reached a turn"
        assert late, "no top-up was served to a context during the turn that ended its search"
    await bounded(dut, body(), 300_000)


def tie_channel(gains):
    def channel_fn(sym, group, H):
        return tuple(tuple(((gains[l], 0) if a == l else (0, 0)) for l in range(len(gains))) for a in range(4))
    return channel_fn


def tie_vector(env, gains, qm, noise):
    """Orthogonal layers, and the root layer's in-phase part exactly between -1 and +1, so the two root
    symbols that differ in its b0 give the same distance with the same lower levels."""
    rng = env.source.rng
    layers = len(gains)
    amps = model.amplitudes(qm)

    def re_fn(index, re_rec):
        y = []
        for a in range(4):
            if a < layers:
                re_part = 0 if a == layers - 1 else gains[a] * rng.choice(amps) + rng.randint(-noise, noise)
                y.append((re_part, gains[a] * rng.choice(amps) + rng.randint(-noise, noise)))
            else:
                y.append((rng.randint(-noise, noise), rng.randint(-noise, noise)))
        re_rec.y = tuple(y)
        re_rec.nv = encode_nv(noise * noise)
        return re_rec
    return re_fn


def tail_tie_turns(det, layers, avg):
    """Leaf turns past node AVG whose distance equals the ML distance at that turn."""
    d_ml = model.DMAX
    found = []
    for position, turn in enumerate(det.res.trace):
        if turn.level == 0 and turn.sym is not None:
            if position and turn.ped == d_ml and layers + position > avg:
                found.append(layers + position)
            if turn.rule == "leaf" and turn.ped < d_ml:
                d_ml = turn.ped
    return found


@cocotb.test()
async def test_tail_tie_on_llr_stream(dut):
    """TR2: a tail leaf at exactly the ML distance through a root symbol whose b0 was never reached. The leaf
    test at level 0 keeps lam', so the leaf passes and the bit's LLR is 0, not the clip level."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_pool_rules = True
        gains = (6000, 5200, 6800, 5600)
        allocs = []
        for index, radius in enumerate((1, 0, 4, 7)):
            desc = Desc(nprb=1, layers=4, qm=4, group=4, order=0, radius=radius, frac=2, avg=20, cap=64,
                        alloc_num=50 + index)
            allocs.append(env.make(desc, channel_fn=tie_channel(gains), re_fn=tie_vector(env, gains, 4, 2500)))

        # The case is there only when the model reaches such a leaf in the tail
        expected = {}
        for alloc in allocs:
            desc = alloc.desc
            for index, used in enumerate(alloc.used):
                det = detect(desc, used, ZERO_PILOT, desc.cap)
                if tail_tie_turns(det, desc.layers, desc.avg):
                    expected[(alloc.desc.alloc_num, index)] = det.llr[(desc.layers - 1) * desc.qm]
        dut._log.info(f"{len(expected)} REs reach a tie leaf in their tail, root b0 LLRs {list(expected.values())}")
        assert len(expected) >= 24, "too few REs reach a tie leaf in their tail"
        assert all(value == 0 for value in expected.values()), \
            "the model leaves a tail tie at a nonzero LLR, which the specification makes 0"

        await env.run(allocs)
        env.finish()
        await env.check_counters()
        seen = 0
        for alloc in allocs:
            desc = alloc.desc
            for index in range(desc.num_re):
                if (desc.alloc_num, index) in expected and alloc.stat[index]["done"]:
                    seen += 1
                    llr = alloc.llr[index * desc.re_bytes + (desc.layers - 1) * desc.qm]
                    assert llr == 0, f"allocation {alloc.tag} RE {index}: root b0 LLR {llr} at a tail tie"
        dut._log.info(f"{seen} REs completed with a tail tie")
        assert seen >= 12, "too few tail-tie REs completed their search"
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_topup_near_finish_by(dut):
    """TR3: one-layer REs never ask, so B stays 0 while they alone run. Then hard 4-layer REs whose finish-by
    time a later cap broadcast shortens ask near it, and a top-up may not pass the turns left."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_pool_rules = True

        # One layer: B must read 0 throughout
        singles = [env.make(Desc(nprb=2, layers=1, qm=qm, group=4, radius=4, avg=avg, cap=64, alloc_num=60 + qm),
                            snr_db=MODULATION_SNR[qm]) for qm, avg in ((2, 1), (4, 4), (6, 8), (8, 2))]
        watcher = env.spawn(env.pool_watch(4))
        await env.run(singles)
        watcher.cancel()
        lent = [entry for entry in env.pool_reads if entry[2]]
        dut._log.info(f"{len(env.pool_reads)} pool reads with one-layer REs alone, {len(lent)} with B > 0")
        assert not lent, f"B {lent[0][2]} at cycle {lent[0][0]} with only one-layer REs in flight"
        await env.check_pool_idle()

        # Caps broadcast in rising order, so no later broadcast shortens an RE after its last top-up
        allocs = []
        for index, low_cap in enumerate((44, 52, 60, 68, 76, 84)):
            allocs.append(env.make(Desc(nprb=1, layers=4, qm=8, group=4, radius=4, avg=64, cap=512,
                                        alloc_num=70 + 2 * index), snr_db=10, re_fn=scrambled(env)))
            allocs.append(env.make(Desc(nprb=1, layers=2, qm=4, group=4, radius=4, avg=8, cap=low_cap,
                                        alloc_num=71 + 2 * index), snr_db=10))
        env.spawn(env.pool_watch(64))
        await env.run(allocs)
        env.finish()
        await env.check_counters()
        await env.check_pool_idle()

        # The turns left are counted as for the trim at dispatch, so an RE may leave no more of a topped-up
        # grant unused than of a trimmed one
        hard = [s for a in allocs if a.desc.cap == 512 for s in a.stat]
        dut._log.info(f"hard REs (NODES, GRANT, DONE, EXH, CUT): "
                      f"{[(s['nodes'], s['grant'], s['done'], s['exh'], s['cut']) for s in hard]}")
        trimmed = [s["grant"] - s["nodes"] for s in hard if not s["done"] and s["grant"] < 64]
        raised = [s["grant"] - s["nodes"] for s in hard if not s["done"] and s["grant"] > 64]
        assert trimmed, "no grant was trimmed, so the turns left were never counted"
        assert not raised or max(raised) <= max(trimmed), \
            f"REs left up to {max(raised)} nodes of a topped-up grant unused, trimmed ones {max(trimmed)}"
        short = [s for s in hard if 64 < s["grant"] < 512 and (s["grant"] - 64) % model.TOPUP_MAX]
        assert short, "no top-up was limited to the turns left before the finish-by time"
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_tail_count_without_status(dut):
    """TR4: REs that end on the grant at AVG or at CAP = AVG + 8, in an allocation without status, then the same
    with status. TAIL_COUNT must count the REs past AVG in both, and it must agree with CAP_COUNT, the node total
    and the LLRs, each of which the model gives at grant AVG or CAP."""
    async def body():
        env = Env(dut)
        await env.start()
        env.sb.check_pool_rules = True
        avg, cap = 16, 24
        quiet = env.make(Desc(nprb=1, layers=4, qm=4, group=4, radius=1, stat_en=False, avg=avg, cap=cap,
                              alloc_num=80), re_fn=scrambled(env))
        loud = env.make(Desc(nprb=1, layers=4, qm=4, group=4, radius=1, avg=avg, cap=cap, alloc_num=81),
                        re_fn=scrambled(env))

        # Each RE must end on the grant at both limits
        replays = []
        for index, used in enumerate(quiet.used):
            at_avg, at_cap = (detect(quiet.desc, used, ZERO_PILOT, limit) for limit in (avg, cap))
            assert at_avg.res.ending == at_cap.res.ending == "grant", f"RE {index} completes within the cap"
            replays.append((at_avg.llr, at_cap.llr))

        await env.run([quiet])
        counters = {}
        for name, offset in (("res", REG_RE_COUNT), ("exh", REG_EXH_COUNT), ("cap", REG_CAP_COUNT),
                             ("cut", REG_CUT_COUNT), ("tail", REG_TAIL_COUNT), ("nodes", REG_NODES_LO)):
            counters[name] = await env.apb.read(offset)
        dut._log.info(f"counters after the allocation without status: {counters}")

        only_cap = both = 0
        for index, (at_avg, at_cap) in enumerate(replays):
            llr = quiet.llr[index * quiet.desc.re_bytes:(index + 1) * quiet.desc.re_bytes]
            assert llr in (at_avg, at_cap), f"RE {index}: LLRs {llr} match the model at neither grant"
            only_cap += llr == at_cap != at_avg
            both += at_avg == at_cap
        res = quiet.desc.num_re
        past = counters["cap"]
        assert counters["res"] == res and counters["exh"] == res and counters["cut"] == 0, counters
        assert counters["nodes"] == res * avg + past * (cap - avg), \
            f"node total {counters['nodes']} with {past} REs at the cap"
        assert only_cap <= past <= only_cap + both, \
            f"{past} REs at the cap, the LLRs show {only_cap} to {only_cap + both}"
        assert only_cap, "no RE's LLRs show that it counted past AVG"
        assert counters["tail"] == past, f"TAIL_COUNT {counters['tail']}, {past} REs counted past AVG"

        await env.run([loud])
        env.finish()
        after = await env.apb.read(REG_TAIL_COUNT)
        dut._log.info(f"TAIL_COUNT {after} after the allocation with status, {tails(loud)} beats with TAIL")
        assert after - counters["tail"] == tails(loud), "TAIL_COUNT disagrees with the status stream"
    await bounded(dut, body(), 100_000)
