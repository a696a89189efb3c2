"""Register, queue and error tests of allocation control, from the interface note."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import hsd_pack

CLK_NS = 2.604

ID, CTRL, STATUS, ERR, ERR_EN = 0x000, 0x004, 0x008, 0x00C, 0x010
POOL_MAX, POOL, TAIL_COUNT = 0x014, 0x018, 0x01C
NODES_LO, NODES_HI, RE_COUNT, EXH_COUNT = 0x020, 0x024, 0x028, 0x02C
CAP_COUNT, CUT_COUNT, ALLOC_COUNT, ERR_COUNT = 0x030, 0x034, 0x038, 0x03C
DESC0, DESC1, DESC2, DESC3, PUSH, ZAPR_COUNT = 0x040, 0x044, 0x048, 0x04C, 0x050, 0x054

BADDESC, QFULL, MISORDER, SHORT, NOTLAST, NLIM, POOLWR, AMISORDER, ASHORT, ANOTLAST = (
    1 << bit for bit in range(10))
ERR_ALL = 0x3FF

RESET_VALUES = {
    ID: 0x48534401, CTRL: 0, STATUS: 0, ERR: 0, ERR_EN: 0, POOL_MAX: 1024,
    NODES_LO: 0, NODES_HI: 0, RE_COUNT: 0, EXH_COUNT: 0, CAP_COUNT: 0,
    CUT_COUNT: 0, TAIL_COUNT: 0, ALLOC_COUNT: 0, ERR_COUNT: 0,
    DESC0: 0, DESC1: 0, DESC2: 0, DESC3: 0, PUSH: 0, ZAPR_COUNT: 0,
}

# Bits that read back after writing all ones, from the register table
RW_MASKS = {
    CTRL: 0x1, ERR_EN: ERR_ALL,
    DESC0: 0x01FF01FF, DESC1: 0x7FF3FF7F, DESC2: 0x03FF03FF, DESC3: 0x0000FF7F,
}

GOOD = dict(first_prb=0, num_prb=52, num_sym=2, layers=4, qm=8, group=4, order_mode=1,
            radius_mode=1, unlimited=0, stat_en=1, soft_en=0, post=0, frac=2, apr_frac=0, avg=64,
            cap=512, clip=127, alloc_num=0x5A)


def desc_words(d):
    return [
        d["first_prb"] | d["num_prb"] << 16,
        d["num_sym"] | d["layers"] << 4 | d["qm"] << 8 | d["group"] << 12
        | d["order_mode"] << 16 | d["radius_mode"] << 28 | d["unlimited"] << 20
        | d["stat_en"] << 21 | d["soft_en"] << 22 | d["post"] << 23 | d["frac"] << 24
        | d["apr_frac"] << 26,
        d["avg"] | d["cap"] << 16,
        d["clip"] | d["alloc_num"] << 8,
    ]


def desc_ok(d):
    """The push checks of the interface note."""
    return (1 <= d["layers"] <= 4 and d["qm"] in (2, 4, 6, 8) and d["group"] in (4, 6, 12)
            and d["num_prb"] >= 1 and d["first_prb"] + d["num_prb"] <= 273
            and 1 <= d["num_sym"] <= 14 and (12 * d["num_prb"]) % d["group"] == 0
            and d["order_mode"] in (0, 1, 2) and 0 <= d["radius_mode"] <= 7
            and d["layers"] <= d["avg"] <= d["cap"] <= 512
            and 1 <= d["clip"] <= 127 and d["frac"] <= 3 and d["post"] <= d["soft_en"])


class Apb:
    def __init__(self, dut):
        self.dut = dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0xF
        dut.pprot.value = 0

    async def access(self, addr, write, data=0, during=None):
        """One transfer; `during` runs in the access phase before the sampling edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = addr
        dut.pwdata.value = data
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        if during:
            during()
        await ReadOnly()
        assert int(dut.pready.value) == 1, "pready low in the access phase"
        rdata = int(dut.prdata.value)
        err = int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        return rdata, err

    async def write(self, addr, data, during=None):
        _, err = await self.access(addr, True, data, during)
        return err

    async def read(self, addr, during=None):
        rdata, err = await self.access(addr, False, 0, during)
        assert err == 0, f"pslverr on a read of {addr:#x}"
        return rdata

    async def push(self, d):
        for offset, word in zip((DESC0, DESC1, DESC2, DESC3), desc_words(d)):
            assert await self.write(offset, word) == 0
        return await self.write(PUSH, 0)


async def start(dut):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    apb = Apb(dut)
    dut.ingest_ctrl_take.value = 0
    dut.ingest_ctrl_err_misorder.value = 0
    dut.ingest_ctrl_err_short.value = 0
    dut.ingest_ctrl_err_notlast.value = 0
    dut.ingest_ctrl_err_amisorder.value = 0
    dut.ingest_ctrl_err_ashort.value = 0
    dut.ingest_ctrl_err_anotlast.value = 0
    dut.egress_ctrl_re_valid.value = 0
    dut.egress_ctrl_re_stat.value = 0
    dut.egress_ctrl_alloc_done.value = 0
    dut.egress_ctrl_alloc_tag.value = 0
    dut.dispatch_ctrl_pool_free.value = 0
    dut.dispatch_ctrl_pool_lent.value = 0
    await reset(dut)
    return apb


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def pulse(dut, signal, value=1, tag=None):
    await FallingEdge(dut.clk)
    signal.value = value
    if tag is not None:
        dut.egress_ctrl_alloc_tag.value = tag
    await FallingEdge(dut.clk)
    signal.value = 0


def status(held, pending):
    return int(held != 0) | held << 8 | pending << 16


@cocotb.test()
async def reset_values(dut):
    apb = await start(dut)
    dut.dispatch_ctrl_pool_free.value = 0x123
    dut.dispatch_ctrl_pool_lent.value = 0x456
    for addr, value in RESET_VALUES.items():
        assert await apb.read(addr) == value, f"reset value of {addr:#x}"
    assert await apb.read(POOL) == 0x04560123
    for addr in (0x058, 0x100, 0xFFC):
        assert await apb.read(addr) == 0
    assert int(dut.ctrl_ingest_enable.value) == 0
    assert int(dut.ctrl_ingest_pend_valid.value) == 0
    assert int(dut.ctrl_dispatch_pool_max.value) == 1024
    assert int(dut.irq.value) == 0

    # No access completes while the block is in reset
    dut.rst_n.value = 0
    dut.psel.value = 1
    dut.penable.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rst_n.value = 1


@cocotb.test()
async def register_access(dut):
    apb = await start(dut)
    for addr, mask in RW_MASKS.items():
        assert await apb.write(addr, 0xFFFFFFFF) == 0
        assert await apb.read(addr) == mask, f"{addr:#x} after all ones"
        assert await apb.write(addr, 0) == 0
        assert await apb.read(addr) == 0
    for _ in range(20):
        addr = random.choice(list(RW_MASKS))
        value = random.getrandbits(32)
        await apb.write(addr, value)
        assert await apb.read(addr) == value & RW_MASKS[addr]

    # Read-only and undefined addresses ignore writes without an error
    for addr in (ID, STATUS, POOL, NODES_LO, RE_COUNT, TAIL_COUNT, ERR_COUNT, ZAPR_COUNT, 0x058,
                 0x800):
        assert await apb.write(addr, 0xFFFFFFFF) == 0
    assert await apb.read(ID) == 0x48534401
    assert await apb.read(STATUS) == 0
    assert await apb.read(ERR) == 0

    await apb.write(CTRL, 1)
    assert int(dut.ctrl_ingest_enable.value) == 1
    await apb.write(CTRL, 0)
    assert int(dut.ctrl_ingest_enable.value) == 0


@cocotb.test()
async def push_and_pending(dut):
    apb = await start(dut)
    assert await apb.push(GOOD) == 0
    assert await apb.read(STATUS) == status(1, 1)
    assert int(dut.ctrl_ingest_pend_valid.value) == 1
    assert int(dut.ctrl_ingest_pend_tag.value) == 0
    assert hsd_pack.unpack("desc_t", dut.ctrl_ingest_pend_desc.value) == GOOD
    assert await apb.read(ERR) == 0

    second = dict(GOOD, first_prb=221, num_prb=52, layers=2, qm=6, group=12, avg=2,
                  cap=2, unlimited=1, alloc_num=0xA5, frac=3, clip=1, order_mode=0)
    assert await apb.push(second) == 0
    assert await apb.read(STATUS) == status(2, 2)
    assert hsd_pack.unpack("desc_t", dut.ctrl_ingest_pend_desc.value) == GOOD

    # Take moves the pending head, done frees the held head
    await pulse(dut, dut.ingest_ctrl_take)
    assert await apb.read(STATUS) == status(2, 1)
    assert int(dut.ctrl_ingest_pend_tag.value) == 1
    assert hsd_pack.unpack("desc_t", dut.ctrl_ingest_pend_desc.value) == second
    await pulse(dut, dut.ingest_ctrl_take)
    assert await apb.read(STATUS) == status(2, 0)
    assert int(dut.ctrl_ingest_pend_valid.value) == 0
    await pulse(dut, dut.egress_ctrl_alloc_done, tag=0)
    assert await apb.read(STATUS) == status(1, 0)
    await pulse(dut, dut.egress_ctrl_alloc_done, tag=1)
    assert await apb.read(STATUS) == status(0, 0)
    assert await apb.read(ALLOC_COUNT) == 2

    # A completion in the read's own cycle shows the count before it
    assert await apb.push(GOOD) == 0
    await pulse(dut, dut.ingest_ctrl_take)

    def done_now():
        dut.egress_ctrl_alloc_done.value = 1
        dut.egress_ctrl_alloc_tag.value = 2

    assert await apb.read(STATUS, during=done_now) == status(1, 0)
    dut.egress_ctrl_alloc_done.value = 0
    assert await apb.read(STATUS) == status(0, 0)

    # A push and a completion in one cycle both take effect
    assert await apb.push(GOOD) == 0
    await pulse(dut, dut.ingest_ctrl_take)
    for offset, word in zip((DESC0, DESC1, DESC2, DESC3), desc_words(second)):
        await apb.write(offset, word)

    def done_tag3():
        dut.egress_ctrl_alloc_done.value = 1
        dut.egress_ctrl_alloc_tag.value = 3

    assert await apb.write(PUSH, 0, during=done_tag3) == 0
    dut.egress_ctrl_alloc_done.value = 0
    assert await apb.read(STATUS) == status(1, 1)
    assert int(dut.ctrl_ingest_pend_tag.value) == 4
    assert hsd_pack.unpack("desc_t", dut.ctrl_ingest_pend_desc.value) == second


BAD_FIELDS = [
    dict(layers=0), dict(layers=5), dict(layers=7), dict(qm=0), dict(qm=3), dict(qm=10),
    dict(group=0), dict(group=5), dict(group=8), dict(group=15), dict(num_prb=0),
    dict(first_prb=222, num_prb=52), dict(first_prb=511, num_prb=1), dict(num_prb=274),
    dict(num_sym=0), dict(num_sym=15), dict(order_mode=3), dict(layers=4, avg=3, cap=64),
    dict(avg=100, cap=99), dict(avg=64, cap=513), dict(avg=600, cap=700), dict(clip=0),
    dict(post=1), dict(post=1, apr_frac=3),
]

GOOD_EDGES = [
    dict(first_prb=221, num_prb=52), dict(first_prb=0, num_prb=273), dict(num_sym=14),
    dict(num_sym=1), dict(layers=1, avg=1, cap=1), dict(layers=4, avg=4, cap=4),
    dict(avg=512, cap=512), dict(clip=1), dict(frac=3, unlimited=1), dict(qm=2, group=6),
    dict(group=12, num_prb=1), dict(order_mode=0, radius_mode=0), dict(order_mode=2, radius_mode=4),
    dict(radius_mode=7), dict(soft_en=1, post=1, apr_frac=3),
    dict(soft_en=1, apr_frac=2, unlimited=1),
]


@cocotb.test()
async def push_checks(dut):
    apb = await start(dut)
    errors = 0
    for change in BAD_FIELDS:
        desc = dict(GOOD, **change)
        assert not desc_ok(desc), change
        assert await apb.push(desc) == 1, f"bad descriptor accepted: {change}"
        errors += 1
        assert await apb.read(ERR) == BADDESC, change
        assert await apb.write(ERR, BADDESC) == 0
        assert await apb.read(ERR) == 0
        assert await apb.read(STATUS) == status(0, 0), change
        assert await apb.read(ERR_COUNT) == errors
    held = 0
    for change in GOOD_EDGES:
        desc = dict(GOOD, **change)
        assert desc_ok(desc), change
        assert await apb.push(desc) == 0, f"good descriptor refused: {change}"
        held += 1
        assert await apb.read(STATUS) == status(held, held)
    assert await apb.read(ERR) == 0

    # Random descriptors against the rules
    for _ in range(60):
        desc = dict(
            first_prb=random.choice([0, 100, 221, 272, 273, random.getrandbits(9)]),
            num_prb=random.choice([0, 1, 52, 273, random.getrandbits(9)]),
            num_sym=random.getrandbits(4), layers=random.getrandbits(3),
            qm=random.getrandbits(4), group=random.choice([4, 6, 12, random.getrandbits(4)]),
            order_mode=random.getrandbits(2), radius_mode=random.getrandbits(3),
            unlimited=random.getrandbits(1), stat_en=random.getrandbits(1),
            soft_en=random.getrandbits(1), post=random.getrandbits(1),
            apr_frac=random.getrandbits(2), frac=random.getrandbits(2), avg=random.getrandbits(10), cap=random.getrandbits(10),
            clip=random.getrandbits(7), alloc_num=random.getrandbits(8))
        expect_ok = desc_ok(desc) and held < 16
        err = await apb.push(desc)
        assert err == int(not expect_ok), desc
        if expect_ok:
            held += 1
        await apb.write(ERR, ERR_ALL)
    assert await apb.read(STATUS) == status(held, held)


@cocotb.test()
async def every_radius_and_order(dut):
    apb = await start(dut)
    codes = [((radius + shift) % 3, radius) for shift in (0, 1) for radius in range(8)]
    for count, (order, radius) in enumerate(codes):
        assert await apb.push(dict(GOOD, order_mode=order, radius_mode=radius, alloc_num=count)) == 0, \
            f"ORDER {order} RADIUS {radius} refused"
    assert await apb.read(ERR) == 0
    for order, radius in codes:
        desc = hsd_pack.unpack("desc_t", dut.ctrl_ingest_pend_desc.value)
        assert (desc["order_mode"], desc["radius_mode"]) == (order, radius), desc
        await pulse(dut, dut.ingest_ctrl_take)


@cocotb.test()
async def queue_full(dut):
    apb = await start(dut)
    for count in range(16):
        assert await apb.push(dict(GOOD, alloc_num=count)) == 0
    assert await apb.read(STATUS) == status(16, 16)
    assert await apb.push(dict(GOOD, alloc_num=99)) == 1
    assert await apb.read(ERR) == QFULL
    assert await apb.read(STATUS) == status(16, 16)

    # A bad descriptor on a full queue sets both bits
    assert await apb.push(dict(GOOD, layers=0)) == 1
    assert await apb.read(ERR) == QFULL | BADDESC
    assert await apb.read(ERR_COUNT) == 3

    # Starting entries frees nothing; completing one frees its slot
    for count in range(16):
        assert int(dut.ctrl_ingest_pend_tag.value) == count
        assert hsd_pack.unpack("desc_t", dut.ctrl_ingest_pend_desc.value)["alloc_num"] == count
        await pulse(dut, dut.ingest_ctrl_take)
    assert await apb.push(GOOD) == 1
    await pulse(dut, dut.egress_ctrl_alloc_done, tag=0)
    assert await apb.read(STATUS) == status(15, 0)
    assert await apb.push(dict(GOOD, alloc_num=16)) == 0
    assert await apb.read(STATUS) == status(16, 1)
    assert int(dut.ctrl_ingest_pend_tag.value) == 0
    assert hsd_pack.unpack("desc_t", dut.ctrl_ingest_pend_desc.value)["alloc_num"] == 16


@cocotb.test()
async def err_w1c_set_wins(dut):
    apb = await start(dut)
    await pulse(dut, dut.ingest_ctrl_err_misorder)
    assert await apb.push(dict(GOOD, qm=5)) == 1
    assert await apb.read(ERR) == MISORDER | BADDESC

    # Clearing one bit leaves the other
    await apb.write(ERR, BADDESC)
    assert await apb.read(ERR) == MISORDER

    # A set in the clearing write's own cycle wins
    def misorder_now():
        dut.ingest_ctrl_err_misorder.value = 1

    await apb.write(ERR, MISORDER, during=misorder_now)
    dut.ingest_ctrl_err_misorder.value = 0
    assert await apb.read(ERR) == MISORDER
    await apb.write(ERR, MISORDER)
    assert await apb.read(ERR) == 0

    # Clearing every bit still keeps a set in the same cycle
    await apb.write(ERR, ERR_ALL, during=misorder_now)
    dut.ingest_ctrl_err_misorder.value = 0
    assert await apb.read(ERR) == MISORDER
    assert await apb.read(ERR_COUNT) == 4

    # Short symbol and missing tlast each set their own bit and count once
    await apb.write(ERR, MISORDER)
    await pulse(dut, dut.ingest_ctrl_err_short)
    assert await apb.read(ERR) == SHORT
    await pulse(dut, dut.ingest_ctrl_err_notlast)
    assert await apb.read(ERR) == SHORT | NOTLAST
    assert await apb.read(ERR_COUNT) == 6


@cocotb.test()
async def pool_max(dut):
    apb = await start(dut)
    loads = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.ctrl_dispatch_pool_load.value):
                loads.append(int(dut.ctrl_dispatch_pool_max.value))

    watcher = cocotb.start_soon(watch())
    assert await apb.write(POOL_MAX, 2048) == 0
    await ClockCycles(dut.clk, 2)
    assert await apb.read(POOL_MAX) == 2048
    assert int(dut.ctrl_dispatch_pool_max.value) == 2048
    assert loads == [2048]

    for bad in (0, 511, 0x1FF):
        assert await apb.write(POOL_MAX, bad) == 1
        assert await apb.read(ERR) == POOLWR
        await apb.write(ERR, POOLWR)
    assert await apb.read(POOL_MAX) == 2048
    assert await apb.write(POOL_MAX, 512) == 0
    assert await apb.write(POOL_MAX, 0xFFFFF000 | 4095) == 0
    assert await apb.read(POOL_MAX) == 4095

    # Refused while an entry is held, started or not
    assert await apb.push(GOOD) == 0
    assert await apb.write(POOL_MAX, 1024) == 1
    assert await apb.read(ERR) == POOLWR
    await pulse(dut, dut.ingest_ctrl_take)
    assert await apb.write(POOL_MAX, 1024) == 1
    assert await apb.read(POOL_MAX) == 4095
    await pulse(dut, dut.egress_ctrl_alloc_done, tag=0)
    assert await apb.write(POOL_MAX, 1024) == 0
    await ClockCycles(dut.clk, 2)
    assert await apb.read(POOL_MAX) == 1024
    assert loads == [2048, 512, 4095, 1024]
    assert await apb.read(ERR_COUNT) == 5
    watcher.cancel()


@cocotb.test()
async def irq_and_enables(dut):
    apb = await start(dut)
    await apb.write(ERR_EN, MISORDER)
    assert await apb.push(dict(GOOD, layers=0)) == 1
    await ClockCycles(dut.clk, 1)
    assert int(dut.irq.value) == 0
    await pulse(dut, dut.ingest_ctrl_err_misorder)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await apb.write(ERR_EN, 0)
    assert int(dut.irq.value) == 0
    await apb.write(ERR_EN, BADDESC)
    assert int(dut.irq.value) == 1
    await apb.write(ERR, BADDESC)
    assert int(dut.irq.value) == 0
    await apb.write(ERR_EN, MISORDER)
    assert int(dut.irq.value) == 1
    await apb.write(ERR, MISORDER)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def counters(dut):
    apb = await start(dut)
    expect = dict(nodes=0, re=0, exh=0, capl=0, cut=0, tail=0, zapr=0, errors=0)
    random.seed(5)
    for _ in range(200):
        stat = hsd_pack.zero("stat_beat_t")
        stat.update(nodes=random.getrandbits(18), exh=random.getrandbits(1),
                    capl=random.getrandbits(1), cut=random.getrandbits(1), tail=random.getrandbits(1),
                    zapr=random.getrandbits(1), hard=random.getrandbits(32),
                    nlim=int(random.random() < 0.05), grant=random.getrandbits(18),
                    index=random.getrandbits(16), alloc=random.getrandbits(4))
        valid = random.random() < 0.7
        await FallingEdge(dut.clk)
        dut.egress_ctrl_re_valid.value = int(valid)
        dut.egress_ctrl_re_stat.value = hsd_pack.pack("stat_beat_t", stat)
        if valid:
            expect["nodes"] += stat["nodes"]
            expect["re"] += 1
            expect["exh"] += stat["exh"]
            expect["capl"] += stat["capl"]
            expect["cut"] += stat["cut"]
            expect["tail"] += stat["tail"]
            expect["zapr"] += stat["zapr"]
            expect["errors"] += stat["nlim"]
    await FallingEdge(dut.clk)
    dut.egress_ctrl_re_valid.value = 0
    await ClockCycles(dut.clk, 3)
    assert await apb.read(NODES_LO) == expect["nodes"]
    assert await apb.read(NODES_HI) == 0
    assert await apb.read(RE_COUNT) == expect["re"]
    assert await apb.read(EXH_COUNT) == expect["exh"]
    assert await apb.read(CAP_COUNT) == expect["capl"]
    assert await apb.read(CUT_COUNT) == expect["cut"]
    assert await apb.read(TAIL_COUNT) == expect["tail"]
    assert await apb.read(ZAPR_COUNT) == expect["zapr"]
    assert await apb.read(ERR_COUNT) == expect["errors"]
    assert await apb.read(ERR) == (NLIM if expect["errors"] else 0)

    # Carry into NODES_HI: whole-limit REs on every cycle
    full = hsd_pack.zero("stat_beat_t")
    full.update(nodes=(1 << 18) - 1)
    cycles = 16386
    await FallingEdge(dut.clk)
    dut.egress_ctrl_re_stat.value = hsd_pack.pack("stat_beat_t", full)
    dut.egress_ctrl_re_valid.value = 1
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)
    dut.egress_ctrl_re_valid.value = 0
    await ClockCycles(dut.clk, 3)
    total = expect["nodes"] + cycles * ((1 << 18) - 1)
    assert await apb.read(NODES_HI) == total >> 32
    assert await apb.read(NODES_LO) == total & 0xFFFFFFFF
    assert await apb.read(RE_COUNT) == expect["re"] + cycles


@cocotb.test()
async def reset_mid_traffic(dut):
    apb = await start(dut)
    await apb.write(CTRL, 1)
    await apb.write(ERR_EN, ERR_ALL)
    await apb.write(POOL_MAX, 3000)
    for count in range(5):
        assert await apb.push(dict(GOOD, alloc_num=count)) == 0
    await pulse(dut, dut.ingest_ctrl_take)
    await pulse(dut, dut.ingest_ctrl_err_misorder)
    assert int(dut.irq.value) == 1

    # Reset lands in the middle of a transfer; the next starts right after release
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = PUSH
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rst_n.value = 1
    assert int(dut.irq.value) == 0
    assert int(dut.ctrl_ingest_pend_valid.value) == 0
    assert int(dut.ctrl_ingest_enable.value) == 0
    assert int(dut.ctrl_dispatch_pool_max.value) == 1024
    for addr, value in RESET_VALUES.items():
        assert await apb.read(addr) == value, f"{addr:#x} after reset"

    # First-cycle access after a release
    await reset(dut)
    assert await apb.read(ID) == 0x48534401
    await reset(dut)
    assert await apb.push(GOOD) == 0
    assert await apb.read(STATUS) == status(1, 1)
    assert int(dut.ctrl_ingest_pend_tag.value) == 0


def pending_numbers(dut):
    """Allocation numbers offered to ingest, oldest first, as far as the mask marks them."""
    mask = int(dut.ctrl_ingest_pend_mask.value)
    bits = str(dut.ctrl_ingest_pend_numbers.value)
    assert len(bits) == 16 * 8
    count = 0
    while mask >> count & 1:
        count += 1
    assert mask == (1 << count) - 1, f"mask {mask:#x} is not a run from the oldest entry"
    return [int(bits[len(bits) - 8 * (age + 1):len(bits) - 8 * age], 2) for age in range(count)]


@cocotb.test()
async def pending_numbers_by_age(dut):
    apb = await start(dut)
    random.seed(6)
    assert pending_numbers(dut) == []
    pending = []
    held = 0
    started = 0
    # Pushes, takes and completions in random order walk the ring more than once
    for _ in range(120):
        action = random.choice(["push", "push", "take", "done"])
        if action == "push" and held < 16:
            number = random.getrandbits(8)
            assert await apb.push(dict(GOOD, alloc_num=number)) == 0
            pending.append(number)
            held += 1
        elif action == "take" and pending:
            await pulse(dut, dut.ingest_ctrl_take)
            pending.pop(0)
        elif action == "done" and held > len(pending):
            await pulse(dut, dut.egress_ctrl_alloc_done, tag=started % 16)
            started += 1
            held -= 1
        await FallingEdge(dut.clk)
        assert pending_numbers(dut) == pending, f"after {action}"
        assert int(dut.ctrl_ingest_pend_valid.value) == int(bool(pending))
    assert started > 16

    # A full queue offers all sixteen numbers
    while held < 16:
        number = random.getrandbits(8)
        assert await apb.push(dict(GOOD, alloc_num=number)) == 0
        pending.append(number)
        held += 1
    while pending and len(pending) < 16 and held > len(pending):
        await pulse(dut, dut.egress_ctrl_alloc_done, tag=started % 16)
        started += 1
        held -= 1
        number = random.getrandbits(8)
        assert await apb.push(dict(GOOD, alloc_num=number)) == 0
        pending.append(number)
        held += 1
    await FallingEdge(dut.clk)
    assert len(pending) == 16 and pending_numbers(dut) == pending

    # Reset empties the list
    await reset(dut)
    assert pending_numbers(dut) == []


@cocotb.test()
async def budget_hold(dut):
    """The hold is the registered OR of the started unlimited allocations, which change at the edge
    that samples a take or a completion."""
    apb = await start(dut)
    random.seed(7)
    pushed = []
    started = []  # tags taken and not yet done, oldest first
    marks = set()  # started unlimited tags
    hold = False
    taken = 0
    done = 0
    rises = 0
    for _ in range(600):
        push = len(pushed) - done < 16 and random.random() < 0.1
        take = not push and taken < len(pushed) and random.random() < 0.3
        finish = not push and bool(started) and random.random() < 0.25
        await FallingEdge(dut.clk)
        dut.ingest_ctrl_take.value = int(take)
        dut.egress_ctrl_alloc_done.value = int(finish)
        dut.egress_ctrl_alloc_tag.value = started[0] if finish else 0
        await ReadOnly()
        assert int(dut.ctrl_ingest_budget_hold.value) == int(hold), f"hold with {marks} started"
        updated = set(marks)
        if finish:
            updated.discard(started.pop(0))
            done += 1
        if take:
            if pushed[taken]["unlimited"]:
                updated.add(taken % 16)
            started.append(taken % 16)
            taken += 1
        await RisingEdge(dut.clk)
        rises += int(not hold and bool(marks))
        hold, marks = bool(marks), updated
        if push:
            desc = dict(GOOD, unlimited=int(random.random() < 0.3), alloc_num=random.getrandbits(8))
            assert await apb.push(desc) == 0
            pushed.append(desc)
            hold = bool(marks)
    assert taken > 30 and rises > 3, (taken, rises)

    # Reset clears the hold while an unlimited allocation is started
    await FallingEdge(dut.clk)
    dut.ingest_ctrl_take.value = 0
    dut.egress_ctrl_alloc_done.value = 0
    while len(pushed) - done >= 16:
        await pulse(dut, dut.egress_ctrl_alloc_done, tag=started.pop(0))
        done += 1
    assert await apb.push(dict(GOOD, unlimited=1)) == 0
    pushed.append(dict(GOOD, unlimited=1))
    while taken < len(pushed):
        await pulse(dut, dut.ingest_ctrl_take)
        taken += 1
    await ClockCycles(dut.clk, 2)
    assert int(dut.ctrl_ingest_budget_hold.value) == 1
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.ctrl_ingest_budget_hold.value) == 0
    await FallingEdge(dut.clk)
    await reset(dut)
    await ClockCycles(dut.clk, 3)
    assert int(dut.ctrl_ingest_budget_hold.value) == 0


@cocotb.test()
async def apr_errors(dut):
    apb = await start(dut)

    # Each a priori error sets its own bit, and a run of MISORDER events adds one a cycle
    await pulse(dut, dut.ingest_ctrl_err_ashort)
    assert await apb.read(ERR) == ASHORT
    await pulse(dut, dut.ingest_ctrl_err_anotlast)
    assert await apb.read(ERR) == ASHORT | ANOTLAST
    await FallingEdge(dut.clk)
    dut.ingest_ctrl_err_amisorder.value = 1
    await ClockCycles(dut.clk, 5, rising=False)
    dut.ingest_ctrl_err_amisorder.value = 0
    assert await apb.read(ERR) == ASHORT | ANOTLAST | AMISORDER
    assert await apb.read(ERR_COUNT) == 7
    await apb.write(ERR, ASHORT | AMISORDER)
    assert await apb.read(ERR) == ANOTLAST
    await apb.write(ERR, ANOTLAST)
    assert await apb.read(ERR) == 0

    # Events of both streams and a bad push in one cycle all count
    for offset, word in zip((DESC0, DESC1, DESC2, DESC3), desc_words(dict(GOOD, post=1))):
        await apb.write(offset, word)

    def everything_now():
        dut.ingest_ctrl_err_amisorder.value = 1
        dut.ingest_ctrl_err_ashort.value = 1
        dut.ingest_ctrl_err_anotlast.value = 1
        dut.ingest_ctrl_err_misorder.value = 1
        dut.ingest_ctrl_err_short.value = 1

    assert await apb.write(PUSH, 0, during=everything_now) == 1
    for signal in (dut.ingest_ctrl_err_amisorder, dut.ingest_ctrl_err_ashort,
                   dut.ingest_ctrl_err_anotlast, dut.ingest_ctrl_err_misorder,
                   dut.ingest_ctrl_err_short):
        signal.value = 0
    assert await apb.read(ERR) == BADDESC | AMISORDER | ASHORT | ANOTLAST | MISORDER | SHORT
    assert await apb.read(ERR_COUNT) == 7 + 6
    assert await apb.read(STATUS) == status(0, 0)

    # A set in the cycle of its own W1C clear wins
    def amisorder_now():
        dut.ingest_ctrl_err_amisorder.value = 1
        dut.ingest_ctrl_err_anotlast.value = 1

    await apb.write(ERR, ERR_ALL, during=amisorder_now)
    dut.ingest_ctrl_err_amisorder.value = 0
    dut.ingest_ctrl_err_anotlast.value = 0
    assert await apb.read(ERR) == AMISORDER | ANOTLAST
    assert await apb.read(ERR_COUNT) == 7 + 6 + 2

    # Interrupt enables of the new bits
    await apb.write(ERR_EN, ASHORT)
    assert int(dut.irq.value) == 0
    await pulse(dut, dut.ingest_ctrl_err_ashort)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await apb.write(ERR, ASHORT)
    assert int(dut.irq.value) == 0
    await apb.write(ERR_EN, AMISORDER)
    assert int(dut.irq.value) == 1
    await apb.write(ERR, ERR_ALL)
    assert int(dut.irq.value) == 0


def packed_slots(signal, width):
    """Slots of a packed array, slot 0 in the low bits; a slot never written reads as None."""
    bits = str(signal.value)
    assert len(bits) == 16 * width
    slots = []
    for slot in range(16):
        field = bits[len(bits) - width * (slot + 1):len(bits) - width * slot]
        slots.append(int(field, 2) if set(field) <= {"0", "1"} else None)
    return slots


@cocotb.test()
async def soft_ring(dut):
    """Soft descriptors enter the ring in push order with the sequence number of their first RE,
    which counts every RE of every accepted push."""
    apb = await start(dut)
    random.seed(8)
    ring = []
    seq = 0
    held = 0
    done = 0
    for step in range(60):
        if held == 16:
            await pulse(dut, dut.ingest_ctrl_take)
            await pulse(dut, dut.egress_ctrl_alloc_done, tag=done % 16)
            done += 1
            held -= 1
        layers, qm = random.randint(1, 4), random.choice((2, 4, 6, 8))
        desc = dict(GOOD, layers=layers, qm=qm, avg=max(layers, 64), num_prb=random.randint(1, 60),
                    num_sym=random.randint(1, 14), soft_en=random.getrandbits(1),
                    alloc_num=random.getrandbits(8))
        bad = random.random() < 0.15
        if bad:
            desc["post"] = 1
            desc["soft_en"] = 0
        assert await apb.push(desc) == int(bad)
        if bad:
            await apb.write(ERR, ERR_ALL)
            continue
        held += 1
        if desc["soft_en"]:
            ring.append((desc["alloc_num"], seq % (1 << 20), 12 * desc["num_prb"] * desc["num_sym"],
                         layers * qm))
        seq += 12 * desc["num_prb"] * desc["num_sym"]
        await FallingEdge(dut.clk)
        assert int(dut.ctrl_ingest_soft_tail.value) == len(ring) % 32
        numbers = packed_slots(dut.ctrl_ingest_soft_numbers, 8)
        firsts = packed_slots(dut.ctrl_ingest_soft_first, 20)
        counts = packed_slots(dut.ctrl_ingest_soft_res, 16)
        sizes = packed_slots(dut.ctrl_ingest_soft_bytes, 6)
        lead_last = packed_slots(dut.ctrl_ingest_soft_lead_last, 20)
        lead_done = packed_slots(dut.ctrl_ingest_soft_lead_done, 4)
        lead_part = packed_slots(dut.ctrl_ingest_soft_lead_part, 6)
        for slot, entry in enumerate(ring[-16:]):
            index = (len(ring) - min(16, len(ring)) + slot) % 16
            assert (numbers[index], firsts[index], counts[index], sizes[index]) == entry, \
                f"slot {index} after push {step}"
            # The first a priori beat of 16 bytes: its last RE, whole REs and bytes left over
            size = entry[3]
            assert lead_last[index] == (entry[1] + 15 // size) % (1 << 20), f"slot {index}"
            assert (lead_done[index], lead_part[index]) == (16 // size, 16 % size), f"slot {index}"
    assert len(ring) > 16

    # Reset empties the ring and restarts the count
    await reset(dut)
    assert int(dut.ctrl_ingest_soft_tail.value) == 0
    assert await apb.push(dict(GOOD, soft_en=1, alloc_num=3)) == 0
    assert await apb.push(dict(GOOD, soft_en=1, alloc_num=4)) == 0
    await FallingEdge(dut.clk)
    assert int(dut.ctrl_ingest_soft_tail.value) == 2
    assert packed_slots(dut.ctrl_ingest_soft_first, 20)[:2] == [0, 12 * 52 * 2]
