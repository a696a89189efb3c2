import random
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import hsd_model as model
import hsd_pack as hp

NUM_ENGINES = hp.param("NUM_ENGINES")
MAX_BITS = hp.param("MAX_BITS")
DONE_W = hp.width("eng_done_t")
DMAX = (1 << 32) - 1
NODE_LIMIT = (1 << 18) - 1
QMS = (2, 4, 6, 8)
COST_MAX = (1 << hp.param("COST_W")) - 1
LD_MAX = hp.param("LD_MAX")


# STIMULUS


def random_lam(rng, d_ml, invn, lsh):
    kind = rng.random()
    if kind < 0.12:
        return DMAX
    if kind < 0.22:
        return d_ml
    if kind < 0.35:
        delta = rng.randint(1, 4)
    elif kind < 0.55 and 1 <= lsh < 60:
        # Close to a rounding boundary of the scaled value
        step = 1 << (lsh - 1)
        target = rng.randint(0, 300) * step
        delta = max(1, target // max(invn, 1) + rng.randint(-2, 2))
    elif kind < 0.8:
        delta = rng.randint(1, 1 << rng.randint(1, 24))
    else:
        delta = rng.randint(1, DMAX)
    return min(DMAX, d_ml + delta)


def random_cost(rng, rclip):
    kind = rng.random()
    if kind < 0.15:
        return 0
    if kind < 0.45:
        return min(COST_MAX, max(0, rclip + rng.randint(-3, 3)))
    if kind < 0.75:
        return rng.randint(0, min(COST_MAX, 2 * rclip))
    return rng.randint(0, COST_MAX)


def random_done(rng, seq, erased=False, soft=False):
    done = hp.zero("eng_done_t")
    tag = done["tag"]
    cfg = tag["cfg"]
    layers = rng.randint(1, 4)
    qm = rng.choice(QMS)
    cfg.update(
        layers=layers,
        qm=qm,
        radius_mode=rng.randint(0, 7),
        unlimited=int(rng.random() < 0.2),
        stat_en=rng.randint(0, 1),
        soft_en=int(soft),
        post=int(soft and rng.random() < 0.3),
        frac=rng.randint(0, 3),
        apr_frac=rng.randint(0, 3),
        avg=rng.randint(layers, 512),
        clip=rng.randint(1, 127),
    )
    cfg["cap"] = rng.randint(cfg["avg"], 512)
    tag.update(
        seq=seq,
        alloc=rng.randint(0, 15),
        grp=rng.randint(0, 15),
        index=rng.randint(0, 65535),
        first_in_group=rng.randint(0, 1),
        last_in_group=rng.randint(0, 1),
        last_in_alloc=rng.randint(0, 1),
        erased=int(erased),
        zapr=int(soft and rng.random() < 0.1),
        arrival=rng.randint(0, (1 << 24) - 1),
    )
    if erased:
        return done
    order = list(range(layers))
    rng.shuffle(order)
    # Levels above L carry arbitrary values that the unit must ignore
    order += [rng.randint(0, 3) for _ in range(4 - layers)]
    lsh = rng.choice([rng.randint(-3, 0), rng.randint(1, 60), rng.randint(8, 40), rng.randint(8, 40)])
    invn = rng.choice([rng.randint((1 << 16) + 1, 1 << 17), rng.randint(0, (1 << 18) - 1)])
    d_ml = rng.choice([0, rng.randint(0, 1 << 12), rng.randint(0, 1 << 28), rng.randint(0, DMAX - 1)])
    grant = rng.randint(layers, 512) if not cfg["unlimited"] else NODE_LIMIT
    done.update(
        order=order,
        zdiag=rng.randint(0, 15) if rng.random() < 0.3 else 0,
        nodes=rng.randint(layers - 1, grant),
        grant=grant,
        held=grant if cfg["unlimited"] else rng.randint(grant, 512),
        exh=rng.randint(0, 1),
        capl=rng.randint(0, 1),
        cut=rng.randint(0, 1),
        nlim=rng.randint(0, 1),
        done=rng.randint(0, 1),
        d_ml=d_ml,
        ml_bits=rng.getrandbits(32),
        lam=[random_lam(rng, d_ml, invn, lsh) for _ in range(MAX_BITS)],
        invn=invn,
        lsh=lsh,
        rclip=rng.choice([rng.randint(1, 1 << 16), rng.randint(1, DMAX)]),
    )
    if soft:
        done["cost"] = [random_cost(rng, done["rclip"]) for _ in range(MAX_BITS)]
        done["prefer"] = rng.getrandbits(MAX_BITS)
    return done


def random_apr(rng, done):
    """The a priori bytes of the RE's slot in output order. Hard and a posteriori REs get noise, which the
    unit must ignore, and a ZAPR RE gets zeros, as rotation gives it."""
    if done["tag"]["zapr"]:
        return [0] * MAX_BITS
    extremes = (-128, -127, 127, -1, 1, 0)
    return [rng.choice(extremes) if rng.random() < 0.2 else rng.randint(-128, 127) for _ in range(MAX_BITS)]


# EXPECTED RECORD


def aligned_apr(la, frac, frac_a):
    """L_A with FA fraction bits aligned to F, -128 read as -127, the magnitude rounded half away from
    zero when bits are dropped."""
    la = max(-127, la)
    if frac >= frac_a:
        return la << (frac - frac_a)
    mag = (abs(la) + (1 << (frac_a - frac - 1))) >> (frac_a - frac)
    return -mag if la < 0 else mag


def soft_llrs(done, la):
    """LLRs of a soft RE in output order, by the rules for the LLRs of a soft RE."""
    tag = done["tag"]
    cfg = tag["cfg"]
    layers, qm, clip = cfg["layers"], cfg["qm"], cfg["clip"]
    extrinsic = not cfg["post"]
    d_ml, rclip, lsh, invn = done["d_ml"], done["rclip"], done["lsh"], done["invn"]
    out = [0] * (layers * qm)
    if tag["erased"]:
        return out
    for level in range(layers):
        layer = done["order"][level]
        for q in range(qm):
            b = level * qm + q
            o = layer * qm + q
            ml = (done["ml_bits"] >> b) & 1
            sign = -1 if ml else 1
            lam = done["lam"][b]
            if lam == DMAX:
                out[o] = sign * clip
                continue
            if cfg["radius_mode"] != 0:
                cost = done["cost"][b]
                if not extrinsic:
                    bound = d_ml + rclip
                elif ml == (done["prefer"] >> b) & 1:
                    bound = d_ml + rclip + cost
                else:
                    bound = d_ml + max(0, rclip - cost)
                lam = min(lam, bound, DMAX)
            delta = lam - d_ml
            if delta == 0:
                mag = 0
            elif lsh < 1:
                mag = LD_MAX
            else:
                mag = max(1, min(LD_MAX, (delta * invn + (1 << (lsh - 1))) >> lsh))
            value = sign * mag
            if extrinsic:
                value -= aligned_apr(la[o], cfg["frac"], cfg["apr_frac"])
            out[o] = max(-clip, min(clip, value))
    return out


def expected_record(done, la=None):
    tag = done["tag"]
    cfg = tag["cfg"]
    layers, qm = cfg["layers"], cfg["qm"]
    count = layers * qm
    if tag["erased"]:
        llr = [0] * count
    elif cfg["soft_en"]:
        llr = soft_llrs(done, la)
    else:
        qr = SimpleNamespace(layers=layers, order=done["order"][:layers])
        rot = SimpleNamespace(rclip=done["rclip"], invn=done["invn"], lsh=done["lsh"])
        res = SimpleNamespace(
            lam=done["lam"], d_ml=done["d_ml"], ml_bits=[(done["ml_bits"] >> b) & 1 for b in range(MAX_BITS)]
        )
        llr = model.llrs(qr, rot, res, qm, cfg["clip"], cfg["radius_mode"])
    zdiag = any((done["zdiag"] >> level) & 1 for level in range(layers))
    hard = 0
    if not tag["erased"]:
        for level in range(layers):
            for q in range(qm):
                hard |= ((done["ml_bits"] >> (level * qm + q)) & 1) << (done["order"][level] * qm + q)
    stat = dict(
        zero=0,
        zapr=int(cfg["soft_en"] and tag["zapr"] and not tag["erased"]),
        hard=hard,
        index=tag["index"],
        tail=done["tail"],
        done=done["done"],
        nlim=done["nlim"],
        zdiag=int(zdiag),
        erased=tag["erased"],
        cut=done["cut"],
        capl=done["capl"],
        exh=done["exh"],
        alloc=tag["alloc"],
        grant=done["grant"],
        nodes=done["nodes"],
    )
    return dict(
        slot=tag["seq"] % 512,
        llr=llr,
        nbytes=count,
        last_in_alloc=tag["last_in_alloc"],
        stat_en=cfg["stat_en"],
        stat=stat,
    )


def record_bytes(rec):
    return [((rec["llr"] >> (8 * i)) & 0xFF) for i in range(MAX_BITS)]


def signed8(value):
    return value - 256 if value & 0x80 else value


# TESTBENCH

AGE_W = hp.param("AGE_W")
AGE_MOD = 1 << AGE_W
HELD_MAX = 4  # completion entries of one engine


def age_of(done):
    return done["tag"]["seq"] % AGE_MOD


def older(a, b):
    return (a - b) % AGE_MOD >= AGE_MOD // 2


def oldest(offers):
    """Index of the oldest offer, the lowest index on equal ages, or None; offers maps index to age."""
    for index, age in sorted(offers.items()):
        if all(other == index or older(age, offers[other]) or (age == offers[other] and index < other)
               for other in offers):
            return index
    if offers:
        raise AssertionError(f"no oldest among the offered ages {offers}")
    return None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.queues = [[] for _ in range(NUM_ENGINES + 1)]  # written later; the last one is the erasure path
        self.held = [[] for _ in range(NUM_ENGINES)]  # records an engine offers from, oldest first
        self.expected = {}
        self.credits = []
        self.records = 0
        self.credit_seen = 0
        self.accepts = []
        self.record_slots = []
        self.wait = [0] * (NUM_ENGINES + 1)
        self.max_wait = 0
        self.overtaken = 0  # grants to an older offer that came in after the oldest offer of the cycle before
        self.errors = []
        self.valid_prob = 1.0
        self.apr = {}  # a priori bytes of each slot, output order
        self.apr_retry_prob = 0.0
        self.apr_reads = dict(valid=0, retry=0)
        # A stale record on the port of every engine that was not granted
        self.stale = hp.pack("eng_done_t", random_done(self.rng, AGE_MOD + 1))

    async def reset(self):
        dut = self.dut
        dut.engine_llr_valid.value = 0
        dut.engine_llr_age.value = 0
        dut.engine_llr_done.value = 0
        dut.dispatch_llr_erase_valid.value = 0
        dut.dispatch_llr_erase_tag.value = 0
        dut.apr_llr_rd_valid.value = 0
        dut.apr_llr_rd_retry.value = 0
        dut.apr_llr_rd_bytes.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def add(self, requester, done):
        slot = done["tag"]["seq"] % 512
        # Records that share a slot while in flight share its a priori entry
        if slot not in self.expected:
            self.apr[slot] = random_apr(self.rng, done)
        self.queues[requester].append(done)
        self.expected.setdefault(slot, []).append((done, self.apr[slot]))

    async def apr_port(self):
        """The a priori RAM: an answer in the cycle after each read, with the slot's bytes or a retry. A read
        that follows a retry is answered, as reservations alternate banks."""
        dut = self.dut
        answer = None
        last_retry = False
        while True:
            dut.apr_llr_rd_valid.value = int(answer is not None and not answer[1])
            dut.apr_llr_rd_retry.value = int(answer is not None and answer[1])
            noise = self.rng.getrandbits(8 * MAX_BITS)
            if answer is not None and not answer[1]:
                dut.apr_llr_rd_bytes.value = sum((b & 0xFF) << (8 * i) for i, b in enumerate(self.apr[answer[0]]))
            else:
                dut.apr_llr_rd_bytes.value = noise
            await ReadOnly()
            answer = None
            if int(dut.llr_apr_rd_en.value):
                retry = not last_retry and self.rng.random() < self.apr_retry_prob
                answer = (int(dut.llr_apr_rd_slot.value), retry)
                self.apr_reads["retry" if retry else "valid"] += 1
                last_retry = retry
            else:
                last_retry = False
            await RisingEdge(dut.clk)

    def pending(self):
        return any(self.queues) or any(self.held)

    def write(self, requester):
        """Moves the requester's next record into its offer, as an engine writes a finished RE."""
        if requester < NUM_ENGINES and len(self.held[requester]) < HELD_MAX:
            done = self.queues[requester].pop(0)
            self.held[requester].append(done)

    def offers(self, erase_offered):
        offers = {}
        for req in range(NUM_ENGINES):
            if self.held[req]:
                offers[req] = age_of(self.engine_head(req))
        if erase_offered:
            offers[NUM_ENGINES] = age_of(self.queues[NUM_ENGINES][0])
        return offers

    def engine_head(self, req):
        ages = {n: age_of(rec) for n, rec in enumerate(self.held[req])}
        return self.held[req][oldest(ages)]

    async def drive(self):
        dut = self.dut
        erase_offered = False
        last_offers = {}
        prior_offers = {}
        last_grant = 0
        while True:
            # The record of last cycle's grant arrives now, and an offer
            # no longer shows it.
            word = 0
            for req in range(NUM_ENGINES):
                record = self.stale
                if (last_grant >> req) & 1:
                    done = self.engine_head(req)
                    self.held[req].remove(done)
                    self.accepts.append(done)
                    self.credits.append(done)
                    record = hp.pack("eng_done_t", done)
                word |= record << (req * DONE_W)
            if (last_grant >> NUM_ENGINES) & 1:
                self.accepts.append(self.queues[NUM_ENGINES].pop(0))
                erase_offered = False

            for req in range(NUM_ENGINES):
                if self.queues[req] and self.rng.random() < self.valid_prob:
                    self.write(req)
            if self.queues[NUM_ENGINES] and (erase_offered or self.rng.random() < self.valid_prob):
                erase_offered = True
                dut.dispatch_llr_erase_tag.value = hp.pack("re_tag_t", self.queues[NUM_ENGINES][0]["tag"])
            offers = self.offers(erase_offered)
            valid = sum(1 << req for req in offers if req < NUM_ENGINES)
            ages = sum(age << (req * AGE_W) for req, age in offers.items() if req < NUM_ENGINES)
            dut.engine_llr_valid.value = valid
            dut.engine_llr_age.value = ages
            dut.engine_llr_done.value = word
            dut.dispatch_llr_erase_valid.value = int(erase_offered)

            await ReadOnly()
            grant = int(dut.llr_engine_grant.value) | (int(dut.llr_dispatch_erase_ready.value) << NUM_ENGINES)
            request = sum(1 << req for req in offers)
            # Reference: the oldest offer of the cycle before, unless that cycle granted
            want = 0
            if not last_grant:
                winner = oldest(last_offers)
                want = 0 if winner is None else 1 << winner
            if grant != want:
                self.errors.append(f"grant {grant:#x} expected {want:#x} from the offers {last_offers}")
            passed = oldest(prior_offers)
            if want and passed is not None and passed in last_offers and not (want >> passed) & 1:
                self.overtaken += 1
            if grant & ~request:
                self.errors.append("grant without an offer")
            for req in range(NUM_ENGINES + 1):
                if (request >> req) & 1:
                    if (grant >> req) & 1:
                        self.wait[req] = 0
                    else:
                        self.wait[req] += 1
                        self.max_wait = max(self.max_wait, self.wait[req])
            prior_offers = last_offers
            last_offers = offers
            last_grant = grant
            await RisingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.llr_rob_valid.value):
                self.check_record(hp.unpack("rob_rec_t", dut.llr_rob_rec.value))
            if int(dut.llr_dispatch_credit_valid.value):
                self.check_credit(hp.unpack("pool_credit_t", dut.llr_dispatch_credit.value))

    def check_record(self, rec):
        slot = rec["slot"]
        self.record_slots.append(slot)
        if slot not in self.expected:
            self.errors.append(f"record for unknown slot {slot}")
            return
        done, la = self.expected[slot].pop(0)
        if not self.expected[slot]:
            del self.expected[slot]
        exp = expected_record(done, la)
        got_bytes = [signed8(b) for b in record_bytes(rec)][: exp["nbytes"]]
        if got_bytes != exp["llr"]:
            self.errors.append(f"slot {slot}: LLRs {got_bytes} expected {exp['llr']}")
        for name in ("nbytes", "last_in_alloc", "stat_en", "stat"):
            if rec[name] != exp[name]:
                self.errors.append(f"slot {slot}: {name} {rec[name]} expected {exp[name]}")
        self.records += 1

    def check_credit(self, credit):
        if not self.credits:
            self.errors.append("credit without an engine completion")
            return
        done = self.credits.pop(0)
        exp = dict(
            unlimited=done["tag"]["cfg"]["unlimited"],
            avg=done["tag"]["cfg"]["avg"],
            grant=done["held"],
            nodes=done["nodes"],
        )
        if credit != exp:
            self.errors.append(f"credit {credit} expected {exp}")
        self.credit_seen += 1

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.pending() and not self.expected:
                break
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 12)
        assert not self.errors, "\n".join(self.errors[:20])
        failures = checker_failures(self.dut) - self.failures_before
        assert failures == 0, f"{failures} assertion failures"
        assert not self.expected, f"{len(self.expected)} records never came"
        assert not self.credits, f"{len(self.credits)} credits never came"


def checker_failures(dut):
    return int(dut.u_hsd_llr_chk.failures.value) + int(dut.u_arb.u_hsd_llr_arb_chk.failures.value)


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    bench = Bench(dut, seed)
    await bench.reset()
    cocotb.start_soon(bench.drive())
    cocotb.start_soon(bench.monitor())
    cocotb.start_soon(bench.apr_port())
    bench.failures_before = checker_failures(dut)
    return bench


@cocotb.test()
async def random_completions(dut):
    """Random completions from every engine and erasures against the model's LLRs."""
    bench = await start(dut, 11)
    bench.valid_prob = 0.1
    seq = 0
    for _ in range(1500):
        erased = bench.rng.random() < 0.08
        requester = NUM_ENGINES if erased else bench.rng.randrange(NUM_ENGINES)
        bench.add(requester, random_done(bench.rng, seq, erased))
        seq = (seq + 1) % (1 << 16)
        if seq % 512 == 0:
            await bench.drain()
    await bench.drain()
    dut._log.info(f"{bench.records} records, {bench.credit_seen} credits checked")
    assert bench.records == 1500


@cocotb.test()
async def full_rate(dut):
    """Every requester always valid: one completion every two cycles, oldest first."""
    bench = await start(dut, 23)
    seq = 0
    per_requester = 20
    for _ in range(per_requester):
        for requester in range(NUM_ENGINES + 1):
            bench.add(requester, random_done(bench.rng, seq, requester == NUM_ENGINES))
            seq += 1
    await RisingEdge(dut.clk)
    first = len(bench.accepts)
    await ClockCycles(dut.clk, 200)
    taken = len(bench.accepts) - first
    await bench.drain()
    total = per_requester * (NUM_ENGINES + 1)
    dut._log.info(f"{taken} completions in 200 cycles, longest wait {bench.max_wait} cycles")
    assert taken == 100, f"{taken} completions in 200 cycles"
    assert bench.max_wait <= 2 * (NUM_ENGINES + 1), f"a requester waited {bench.max_wait} cycles"
    assert bench.records == total


@cocotb.test()
async def corner_values(dut):
    """Ties, one-step LLRs, unreached bits, LSH below one and saturated distances."""
    bench = await start(dut, 37)
    rng = bench.rng
    cases = []
    for lsh, invn, d_ml, deltas, radius, rclip in (
        (20, 1 << 17, 1000, [0, 1, 2, 3, 4, 5, 1 << 20, DMAX], 0, 1),
        (0, 1 << 17, 5, [0, 1, 7, DMAX], 0, 1),
        (-3, 99999, 0, [0, 1, DMAX, 12], 1, 4),
        (57, (1 << 18) - 1, DMAX - 10, [0, 1, 10, DMAX], 1, DMAX),
        (1, 1, 0, [1, 2, 3, 253, 254, 255, 256, 1 << 31], 0, 1),
        (12, 65537, 100, [4096 * k for k in range(8)], 1, 20000),
        (30, 70000, 0, [DMAX, DMAX - 1, 1 << 31, 1 << 30], 1, 1),
    ):
        done = random_done(rng, len(cases))
        cfg = done["tag"]["cfg"]
        cfg.update(layers=4, qm=8, radius_mode=radius, clip=rng.choice([1, 64, 127]))
        done["order"] = [2, 0, 3, 1]
        lam = [min(DMAX, d_ml + deltas[b % len(deltas)]) for b in range(MAX_BITS)]
        done.update(lsh=lsh, invn=invn, d_ml=d_ml, lam=lam, rclip=rclip)
        cases.append(done)
    for index, done in enumerate(cases):
        bench.add(index % NUM_ENGINES, done)
    await bench.drain()
    assert bench.records == len(cases)


@cocotb.test()
async def radius_codes(dut):
    """Code 0 leaves the counter distances unclipped, and every other code clips them to D + RCLIP."""
    bench = await start(dut, 41)
    rng = bench.rng
    d_ml, rclip, clip = 5000, 40, 127
    deltas = [0, 1, 39, 40, 41, 100, 126, 127, 128, 1000, None]  # None is a bit never reached
    # With INVN = 2^17 and LSH = 17 the scaled magnitude equals the distance difference
    invn, lsh = 1 << 17, 17
    cases = []
    for code in range(8):
        for _ in range(2):
            done = random_done(rng, len(cases))
            cfg = done["tag"]["cfg"]
            cfg.update(layers=4, qm=8, radius_mode=code, clip=clip)
            done["order"] = [0, 1, 2, 3]
            picks = [rng.choice(deltas) for _ in range(MAX_BITS)]
            lam = [DMAX if delta is None else d_ml + delta for delta in picks]
            done.update(lsh=lsh, invn=invn, d_ml=d_ml, lam=lam, rclip=rclip)
            want = []
            for b, delta in enumerate(picks):
                if delta is None:
                    mag = clip
                else:
                    mag = min(clip, delta if code == 0 else min(delta, rclip))
                want.append(-mag if (done["ml_bits"] >> b) & 1 else mag)
            assert expected_record(done)["llr"] == want, f"radius code {code}"
            assert any(delta is not None and delta > rclip for delta in picks)
            cases.append(done)
    for index, done in enumerate(cases):
        bench.add(index % NUM_ENGINES, done)
    await bench.drain()
    assert bench.records == len(cases)


def spread_ages(bench, base, count, erase_share, per_engine=None):
    """Records of distinct sequence numbers within a window that every RE in flight fits, dealt out
    to random engines in a random order, erased REs in order as the dispatcher hands them over."""
    rng = bench.rng
    seqs = [(base + offset) % (1 << 16) for offset in sorted(rng.sample(range(ROB_WINDOW), count))]
    erased = [seq for seq in seqs if rng.random() < erase_share]
    searched = [seq for seq in seqs if seq not in erased]
    rng.shuffle(searched)
    for seq in erased:
        bench.add(NUM_ENGINES, random_done(rng, seq, erased=True))
    for seq in searched:
        room = [req for req in range(NUM_ENGINES) if per_engine is None or len(bench.queues[req]) < per_engine]
        bench.add(rng.choice(room), random_done(rng, seq))
    return seqs


ROB_WINDOW = 500  # below the 512 reorder slots


@cocotb.test()
async def oldest_first_order(dut):
    """Completions held in every engine at once, across the wrap of the age, leave in age order."""
    bench = Bench(dut, 53)
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    await bench.reset()
    bench.failures_before = checker_failures(dut)
    for base in (3 * AGE_MOD - 250, (1 << 16) - 200):
        seqs = spread_ages(bench, base, 60, 0.15, per_engine=HELD_MAX)
        assert bench.queues[NUM_ENGINES] and any(bench.queues[:NUM_ENGINES])
        # Every engine holds its records before the first offer
        for req in range(NUM_ENGINES):
            while bench.queues[req]:
                bench.write(req)
        bench.record_slots = []
        drive = cocotb.start_soon(bench.drive())
        monitor = cocotb.start_soon(bench.monitor())
        apr = cocotb.start_soon(bench.apr_port())
        await bench.drain()
        drive.cancel()
        monitor.cancel()
        apr.cancel()
        want = [seq % 512 for seq in seqs]
        assert bench.record_slots == want, f"records left as {bench.record_slots}, oldest first is {want}"
    assert bench.records == 120


@cocotb.test()
async def oldest_first_random(dut):
    """Engines write completions out of age order at random times, and each grant goes to the
    oldest offer of the cycle before."""
    bench = await start(dut, 59)
    bench.valid_prob = 0.3
    total = 0
    for batch, base in enumerate((900, 1900, (1 << 16) - 300, 5000)):
        total += len(spread_ages(bench, base, 300, 0.08 * batch))
        await bench.drain()
    dut._log.info(f"{bench.records} records, {bench.credit_seen} credits, longest wait {bench.max_wait} cycles, "
                  f"{bench.overtaken} grants to an older offer that came in a cycle after the oldest one")
    assert bench.records == total
    assert bench.overtaken, "no older record overtook the oldest offer of the cycle before"


@cocotb.test()
async def equal_ages(dut):
    """Offers of one age from several requesters go out lowest requester first."""
    bench = Bench(dut, 61)
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    await bench.reset()
    bench.failures_before = checker_failures(dut)
    rng = bench.rng
    ages = sorted(rng.sample(range(ROB_WINDOW), 12))
    order = []
    for age in ages:
        requesters = sorted(rng.sample(range(NUM_ENGINES + 1), rng.randint(2, 4)))
        for req in requesters:
            order.append((age, req))
    # Records of one slot are checked in the order they were added, which is
    # the expected order of their grants.
    for age, req in order:
        bench.add(req, random_done(rng, age + AGE_MOD * rng.randint(0, 63), erased=req == NUM_ENGINES))
    for req in range(NUM_ENGINES):
        bench.held[req] = bench.queues[req][:HELD_MAX]
        bench.queues[req] = bench.queues[req][HELD_MAX:]
    cocotb.start_soon(bench.drive())
    cocotb.start_soon(bench.monitor())
    cocotb.start_soon(bench.apr_port())
    await bench.drain()
    assert bench.records == len(order)


# SOFT INPUT


def directed_soft(rng, seq, clip, frac, frac_a, bits, post=False, radius_mode=1, rclip=None, layers=4, qm=8):
    """A soft RE whose level-0 bits are given as (delta, ml, prefer, cost), delta None for a bit never
    reached. With INVN = 2^17 and LSH = 17 one metric unit is one LLR step, and RCLIP is the clip level."""
    done = random_done(rng, seq, soft=True)
    cfg = done["tag"]["cfg"]
    cfg.update(layers=layers, qm=qm, radius_mode=radius_mode, clip=clip, frac=frac, apr_frac=frac_a,
               post=int(post), soft_en=1)
    done["tag"]["zapr"] = 0
    d_ml = 1000
    lam, ml_bits, prefer, cost = [], 0, 0, []
    for b in range(MAX_BITS):
        delta, ml, pref, a = bits[b % len(bits)]
        lam.append(DMAX if delta is None else d_ml + delta)
        ml_bits |= ml << b
        prefer |= pref << b
        cost.append(a)
    done.update(order=list(range(4)), zdiag=0, d_ml=d_ml, lam=lam, ml_bits=ml_bits, prefer=prefer, cost=cost,
                invn=1 << 17, lsh=17, rclip=clip if rclip is None else rclip)
    return done


async def run_directed(bench, cases):
    """Each case is (done, a priori bytes in output order, expected LLRs or None)."""
    for index, (done, la, want) in enumerate(cases):
        slot = done["tag"]["seq"] % 512
        assert slot not in bench.expected
        bench.add(NUM_ENGINES if done["tag"]["erased"] else index % NUM_ENGINES, done)
        bench.apr[slot] = la
        bench.expected[slot][-1] = (done, la)
        if want is not None:
            got = expected_record(done, la)["llr"]
            assert got[: len(want)] == want, f"reference gives {got[:len(want)]}, the case expects {want}"
    await bench.drain()
    assert bench.records == len(cases)


@cocotb.test()
async def soft_random(dut):
    """Soft REs in both output modes, hard and erased REs mixed, with a priori reads retried at random."""
    bench = await start(dut, 71)
    bench.valid_prob = 0.2
    bench.apr_retry_prob = 0.3
    seq = 0
    for _ in range(1500):
        erased = bench.rng.random() < 0.06
        soft = bench.rng.random() < 0.75
        requester = NUM_ENGINES if erased else bench.rng.randrange(NUM_ENGINES)
        bench.add(requester, random_done(bench.rng, seq, erased, soft=soft))
        seq = (seq + 1) % (1 << 16)
        if seq % 512 == 0:
            await bench.drain()
    await bench.drain()
    dut._log.info(f"{bench.records} records, a priori reads {bench.apr_reads}")
    assert bench.records == 1500
    assert bench.apr_reads["retry"] > 50 and bench.apr_reads["valid"] > 500


@cocotb.test()
async def soft_full_rate(dut):
    """Soft completions from every requester at once still leave one RE every two cycles."""
    bench = await start(dut, 73)
    bench.apr_retry_prob = 0.5
    seq = 0
    for _ in range(20):
        for requester in range(NUM_ENGINES + 1):
            bench.add(requester, random_done(bench.rng, seq, requester == NUM_ENGINES, soft=True))
            seq += 1
    await RisingEdge(dut.clk)
    first = len(bench.accepts)
    await ClockCycles(dut.clk, 200)
    taken = len(bench.accepts) - first
    await bench.drain()
    assert taken == 100, f"{taken} completions in 200 cycles"
    assert bench.records == 20 * (NUM_ENGINES + 1)


@cocotb.test()
async def soft_clip_cases(dut):
    """Extrinsic and a posteriori LLRs of agreeing and disagreeing bits at clip levels 127 and 64."""
    bench = await start(dut, 79)
    bench.apr_retry_prob = 0.5
    rng = bench.rng
    cases = []
    # F = 3, CLIP = 127: L_A = +127 and +40 from the channel give L_E = +40, where the hard clip would
    # have left L_D = 127 and L_E = 0. A disagreeing bit with L_A = +40 has its radius cut to 87.
    agree = (167, 0, 0, 127)
    disagree = (200, 1, 0, 40)
    disagree_near = (50, 1, 0, 40)
    bits = [agree, disagree, disagree_near]
    la = [127, 40, 40] * 11
    cases.append((directed_soft(rng, 0, 127, 3, 3, bits), la[:32], [40, -127, -90]))
    cases.append((directed_soft(rng, 1, 127, 3, 3, bits, post=True), la[:32], [127, -127, -50]))
    # CLIP = 64: L_A = +80 and +30 give L_E = +30. A disagreeing bit whose cost passes RCLIP is clipped to
    # D, so L_D = 0 and L_E = -L_A, clipped.
    agree = (110, 0, 0, 80)
    disagree = (500, 1, 0, 80)
    negative = (20, 1, 1, 30)  # L_A = -30 and an ML bit of 1 agree
    bits = [agree, disagree, negative]
    la = [80, 80, -30] * 11
    cases.append((directed_soft(rng, 2, 64, 3, 3, bits), la[:32], [30, -64, 10]))
    cases.append((directed_soft(rng, 3, 64, 3, 3, bits, post=True), la[:32], [64, -64, -20]))
    # Without a radius L_D is not clipped before L_A is taken off
    bits = [(300, 0, 0, 0), (150, 1, 1, 0)]
    la = [120, -120] * 16
    cases.append((directed_soft(rng, 4, 127, 3, 3, bits, radius_mode=0), la, [127, -30]))
    # With a radius the clipped L_D can fall below L_A, so the extrinsic sign differs from the ML bit
    cases.append((directed_soft(rng, 5, 100, 3, 3, bits, radius_mode=6), la, [-20, 20]))
    await run_directed(bench, cases)


@cocotb.test()
async def soft_fractions(dut):
    """Every pair of F and FA, with a priori bytes on the rounding boundaries and -128."""
    bench = await start(dut, 83)
    rng = bench.rng
    # Hand-worked alignments: (F, FA, L_A, LA_F)
    for frac, frac_a, la, want in ((0, 3, -4, -1), (0, 3, -3, 0), (0, 3, -5, -1), (0, 3, 4, 1), (0, 3, 3, 0),
                                   (0, 3, -127, -16), (0, 2, -127, -32), (3, 0, -128, -1016), (1, 2, -1, -1),
                                   (1, 2, 1, 1), (1, 2, -2, -1), (2, 1, 5, 10), (3, 3, -128, -127)):
        assert aligned_apr(la, frac, frac_a) == want, (frac, frac_a, la)
    values = [-128, -127, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 63, 64, 127]
    cases = []
    for frac in range(4):
        for frac_a in range(4):
            bits = [(rng.randint(0, 60), rng.randint(0, 1), rng.randint(0, 1), rng.randint(0, 200))
                    for _ in range(8)]
            la = [values[(b + 3 * frac + frac_a) % len(values)] for b in range(MAX_BITS)]
            done = directed_soft(rng, len(cases), 127, frac, frac_a, bits)
            cases.append((done, la, None))
    await run_directed(bench, cases)


@cocotb.test()
async def soft_unreached_saturation_zeros(dut):
    """Unreached bits, L_D at its 2,047 bound, erased soft REs and zero-diagonal layers, in both modes.
    Zero-diagonal layers follow the rules of every other layer."""
    bench = await start(dut, 89)
    rng = bench.rng
    cases = []
    for post in (False, True):
        # A bit never reached keeps the clip level with the ML sign, whatever L_A says
        bits = [(None, 0, 1, 500), (None, 1, 0, 0), (None, 1, 1, 7)]
        la = [-127, 127, 100] * 11
        clip = 90
        cases.append((directed_soft(rng, len(cases), clip, 3, 3, bits, post=post), la[:32],
                      [clip, -clip, -clip]))
        # L_D saturates at 2,047 and never wraps, also for LSH below one
        for lsh in (1, 3, 0, -2):
            done = random_done(rng, len(cases), soft=True)
            cfg = done["tag"]["cfg"]
            cfg.update(post=int(post), radius_mode=0, clip=rng.choice([1, 64, 127]))
            done["tag"]["zapr"] = 0
            done["zdiag"] = 0
            done.update(lsh=lsh, invn=(1 << 18) - 1, d_ml=0,
                        lam=[rng.choice([DMAX - 1, 1 << 31, 4096 + 5, (1 << 24) + 3]) for _ in range(MAX_BITS)])
            cases.append((done, [rng.randint(-128, 127) for _ in range(MAX_BITS)], None))
        # An erased soft RE leaves zeros and no hard bits, whatever its slot holds
        done = random_done(rng, len(cases), erased=True, soft=True)
        done["tag"]["cfg"]["post"] = int(post)
        done["tag"]["zapr"] = 1
        cases.append((done, [rng.choice([-128, 127, 55]) for _ in range(MAX_BITS)], None))
        # Zero-diagonal layers of a soft RE leave their LLRs as any other layer, unreached bits included
        for layers in (4, 2):
            done = random_done(rng, len(cases), soft=True)
            done["tag"]["cfg"].update(post=int(post), layers=layers, qm=rng.choice(QMS))
            done["order"] = list(range(layers))[::-1] + list(range(4 - layers))
            done["zdiag"] = 0b0101
            done["lam"] = [rng.choice([DMAX, done["d_ml"] + 9000]) for _ in range(MAX_BITS)]
            cases.append((done, [rng.randint(-128, 127) for _ in range(MAX_BITS)], None))
    # The same zero diagonals leave a hard RE's LLRs as before
    done = random_done(rng, len(cases))
    done["zdiag"] = 0b1111
    cases.append((done, [0] * MAX_BITS, None))
    await run_directed(bench, cases)
    zdiag = [c for c in cases if c[0]["tag"]["cfg"]["soft_en"] and c[0]["zdiag"] and not c[0]["tag"]["erased"]]
    assert zdiag and all(any(expected_record(done, la)["llr"]) for done, la, _ in zdiag)


@cocotb.test()
async def soft_status(dut):
    """The status beat carries the hard bits in output order, zero past L Qm, and ZAPR of a soft RE."""
    bench = await start(dut, 97)
    rng = bench.rng
    cases = []
    for index in range(40):
        soft = index % 2 == 0
        done = random_done(rng, index, erased=index % 9 == 8, soft=soft)
        done["tag"]["zapr"] = int(index % 4 != 1)  # also set on hard REs, which must not show it
        cfg = done["tag"]["cfg"]
        cfg["stat_en"] = 1
        cases.append((done, [0] * MAX_BITS, None))
    await run_directed(bench, cases)
    hard = [expected_record(done, la)["stat"]["hard"] for done, la, _ in cases]
    assert any(h >> 16 for h in hard) and any(h and h < (1 << 8) for h in hard)
    assert any(expected_record(done, la)["stat"]["zapr"] for done, la, _ in cases)


@cocotb.test()
async def soft_reference_agrees_with_study_model(dut):
    """Cross-check of the testbench's soft LLR rule against the study model, where the two coincide:
    F >= FA, a fixed clip, no zero diagonal and |L_D| below 2,047."""
    import soft_model

    rng = random.Random(101)
    checked = 0
    for _ in range(300):
        done = random_done(rng, 0, soft=True)
        cfg = done["tag"]["cfg"]
        cfg["radius_mode"] = 1
        cfg["apr_frac"] = rng.randint(0, cfg["frac"])
        done["zdiag"] = 0
        done["invn"] = rng.randint(1 << 16, 1 << 17)
        done["lsh"] = rng.randint(14, 19)
        done["lam"] = [done["d_ml"] + rng.randint(0, 300) if rng.random() < 0.9 else DMAX for _ in range(MAX_BITS)]
        done["lam"] = [min(DMAX, v) for v in done["lam"]]
        la = random_apr(rng, done)
        layers, qm = cfg["layers"], cfg["qm"]
        qr = SimpleNamespace(layers=layers, order=done["order"][:layers])
        rot = SimpleNamespace(rclip=done["rclip"], invn=done["invn"], lsh=done["lsh"])
        ml = [(done["ml_bits"] >> b) & 1 for b in range(MAX_BITS)]
        prefer = [(done["prefer"] >> b) & 1 for b in range(MAX_BITS)]
        res = SimpleNamespace(lam=done["lam"], d_ml=done["d_ml"], ml_bits=ml, rho=None)
        # The study model has no bound on L_D, so REs that reach it are left out
        posterior = soft_model.soft_llrs(qr, rot, res, qm, 1 << 20, 1, [0] * (layers * qm), cfg["frac"],
                                         cfg["apr_frac"], done["cost"], prefer, extrinsic=not cfg["post"])
        if any(abs(v) >= LD_MAX for v in posterior):
            continue
        study = soft_model.soft_llrs(qr, rot, res, qm, cfg["clip"], 1, [max(-127, v) for v in la[: layers * qm]],
                                     cfg["frac"], cfg["apr_frac"], done["cost"], prefer, extrinsic=not cfg["post"])
        assert soft_llrs(done, la) == study, f"testbench {soft_llrs(done, la)} study model {study}"
        checked += 1
    assert checked > 100, f"only {checked} REs compared"


@cocotb.test()
async def soft_latency(dut):
    """A lone soft RE, extrinsic with and without a retried a priori read, leaves as many cycles after its
    grant as a hard RE: one cycle for the record read and eight in the unit."""
    bench = await start(dut, 103)
    rng = bench.rng
    gaps = []
    for index, (soft, post, retry) in enumerate(((False, False, 0.0), (True, False, 0.0), (True, False, 1.0),
                                                 (True, True, 0.0))):
        done = random_done(rng, index, soft=soft)
        done["tag"]["cfg"]["post"] = int(post)
        bench.apr_retry_prob = retry
        bench.add(index % NUM_ENGINES, done)
        grant_cycle = None
        for cycle in range(200):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if grant_cycle is None and int(dut.llr_engine_grant.value):
                grant_cycle = cycle
            if int(dut.llr_rob_valid.value):
                gaps.append(cycle - grant_cycle)
                break
        await bench.drain()
    dut._log.info(f"grant to record: {gaps} cycles")
    assert gaps == [9] * 4, f"grant to record took {gaps} cycles"
