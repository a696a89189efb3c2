from dataclasses import replace

import cocotb

from hsd_env import (ERR_BADDESC, ERR_MISORDER, ERR_NOTLAST, ERR_QFULL, ERR_SHORT, KIND_RX, QUEUE_DEPTH, REG_STATUS,
                     Beat, Desc, Env, apply_view, bounded)


def position_of(alloc, index):
    return next(pos for pos, beat in enumerate(alloc.beats) if beat.re == index)


def symbol_end(alloc, sym):
    return position_of(alloc, (sym + 1) * alloc.desc.re_per_sym - 1)


def short_symbol(alloc, position):
    """tlast on the beat at position, and the rest of its symbol never sent."""
    sym = (alloc.beats[position].user >> 3) & 15
    end = symbol_end(alloc, sym)
    alloc.beats[position] = replace(alloc.beats[position], last=1)
    del alloc.beats[position + 1:end + 1]


def missing_tlast(alloc, sym):
    end = symbol_end(alloc, sym)
    alloc.beats[end] = replace(alloc.beats[end], last=0)


def misordered(alloc, position, following):
    """A beat of kind 5 at position, then `following` beats of the same symbol, then the next symbol."""
    sym = (alloc.beats[position].user >> 3) & 15
    end = symbol_end(alloc, sym)
    kept = alloc.beats[position:position + following]
    assert not any(beat.last for beat in kept)
    stray = Beat(alloc.beats[position].data, 5 | sym << 3, 0)
    alloc.beats[position:end + 1] = [stray] + kept


@cocotb.test()
async def test_counters_after_errors(dut):
    """A mixed run with a short symbol, missing tlast, misordered beats, a skipped allocation, bad pushes and a
    full queue, then every counter and ERR against the status stream, the model and the ingest rules."""
    async def body():
        env = Env(dut)
        await env.start()
        plan = [
            dict(layers=4, qm=8, group=4, nsym=2, avg=64, cap=128, snr=14),
            dict(layers=2, qm=4, group=4, nsym=2, avg=16, cap=32, snr=16),
            dict(layers=3, qm=6, group=6, nsym=2, avg=48, cap=96, snr=18),
            dict(layers=4, qm=4, group=4, nsym=3, avg=32, cap=64, snr=12),
            dict(layers=1, qm=2, group=12, nsym=1, avg=4, cap=8, snr=10),
            dict(layers=2, qm=8, group=4, nsym=1, unlimited=True, radius=0, stat_en=False, snr=22),
            dict(layers=4, qm=6, group=12, nprb=2, order=1, avg=64, cap=256, snr=12),
            dict(layers=1, qm=4, group=6, avg=4, cap=8, snr=8),
            dict(layers=3, qm=2, group=4, unlimited=True, radius=1, snr=6),
            dict(layers=4, qm=8, group=4, avg=128, cap=128, snr=10),
            dict(layers=2, qm=6, group=4, nsym=2, avg=24, cap=48, snr=15),
            dict(layers=4, qm=2, group=6, nsym=2, avg=16, cap=32, snr=9),
            dict(layers=2, qm=2, group=12, avg=8, cap=16, snr=5),
            dict(layers=4, qm=4, group=4, avg=8, cap=8, snr=12),
            dict(layers=3, qm=8, group=12, order=1, avg=64, cap=512, snr=18),
            dict(layers=4, qm=8, group=4, avg=64, cap=512, snr=20),
        ]
        allocs = []
        for index, fields in enumerate(plan):
            fields = dict(fields)
            snr = fields.pop("snr")
            allocs.append(env.make(Desc(alloc_num=100 + index, **fields), snr_db=snr))
        assert len(allocs) == QUEUE_DEPTH

        # Stream errors
        short_symbol(allocs[1], position_of(allocs[1], 5))
        missing_tlast(allocs[2], 0)
        misordered(allocs[3], position_of(allocs[3], 18), 3)
        allocs[4].beats = []
        last_column = position_of(allocs[10], 8) - 1
        short_symbol(allocs[10], last_column)
        short_symbol(allocs[11], position_of(allocs[11], 15))
        missing_tlast(allocs[12], 0)
        view = apply_view(allocs, [beat for alloc in allocs for beat in alloc.beats])
        assert view.skipped[4] and sum(view.skipped) == 1 and view.closed == 0
        assert (view.short, view.notlast, view.dropped) == (3, 2, 4), (view.short, view.notlast, view.dropped)

        # Bad pushes, then a full queue
        await env.push(Desc(layers=0), expect_error=True)
        await env.push(Desc(cap=600), expect_error=True)
        for alloc in allocs:
            await env.submit(alloc)
        await env.push(Desc(alloc_num=200), expect_error=True)
        await env.push(Desc(qm=5, alloc_num=201), expect_error=True)
        push_events = 2 + 1 + 2

        for alloc in allocs:
            await env.send(alloc)
        await env.drain()

        # The counters are read and compared before the LLR check fails the test, so both are reported
        events = push_events + view.misorder_events + view.short + view.notlast
        wrong = await env.counter_mismatches(
            err_events=events, err_bits=ERR_BADDESC | ERR_QFULL | ERR_MISORDER | ERR_SHORT | ERR_NOTLAST)
        counts = env.sb.counts
        erased = sum(len(alloc.erased) for alloc in allocs)
        dut._log.info(f"{counts['res']} REs, {erased} erased, {counts['exh']} ended by the grant, {counts['cap']} "
                      f"by the cap, {counts['cut']} cut")
        free, lent = await env.read_pool()
        held = (await env.apb.read(REG_STATUS) >> 8) & 0x1F
        env.finish()
        assert not wrong, "counters: " + "; ".join(wrong)
        nlim = sum(stat["nlim"] for alloc in allocs if alloc.desc.stat_en for stat in alloc.stat)
        assert nlim == 0, f"{nlim} unlimited REs reached the node limit"
        assert lent == 0, f"{lent} nodes still lent with the block idle"
        assert held == 0, f"{held} queue entries still held"
        assert counts["exh"] and counts["cap"], "no RE ended by the grant or the cap"
    await bounded(dut, body(), 300_000)
