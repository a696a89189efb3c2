import random
import re
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from hsd_env import (CLK_PS, ERR_BADDESC, ERR_MISORDER, ERR_NOTLAST, ERR_POOLWR, ERR_QFULL, ERR_SHORT, ID_VALUE,
                     KIND_RX, POOL_MAX_RESET, QUEUE_DEPTH, REG_CTRL, REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3,
                     REG_ERR, REG_ERR_COUNT, REG_ERR_EN, REG_ID, REG_POOL, REG_POOL_MAX, REG_PUSH, REG_RE_COUNT,
                     REG_STATUS, REG_ZAPR_COUNT, Beat, Desc, Env, apply_view, bounded, ingest_view, now)
from test_counters import (completion_trial, finish_with_misorder, missing_tlast, position_of, send_steps,
                           short_symbol)

# REGISTER MAP AS SPECIFIED
# name: (offset, access)
REGISTERS = {
    "ID": (0x000, "RO"),
    "CTRL": (0x004, "RW"),
    "STATUS": (0x008, "RO"),
    "ERR": (0x00C, "W1C"),
    "ERR_EN": (0x010, "RW"),
    "POOL_MAX": (0x014, "RW"),
    "POOL": (0x018, "RO"),
    "TAIL_COUNT": (0x01C, "RO"),
    "NODES_LO": (0x020, "RO"),
    "NODES_HI": (0x024, "RO"),
    "RE_COUNT": (0x028, "RO"),
    "EXH_COUNT": (0x02C, "RO"),
    "CAP_COUNT": (0x030, "RO"),
    "CUT_COUNT": (0x034, "RO"),
    "ALLOC_COUNT": (0x038, "RO"),
    "ERR_COUNT": (0x03C, "RO"),
    "DESC0": (0x040, "RW"),
    "DESC1": (0x044, "RW"),
    "DESC2": (0x048, "RW"),
    "DESC3": (0x04C, "RW"),
    "PUSH": (0x050, "WO"),
    "ZAPR_COUNT": (0x054, "RO"),
}

# register: {field: (high bit, low bit)}
FIELDS = {
    "CTRL": {"ENABLE": (0, 0)},
    "STATUS": {"BUSY": (0, 0), "HELD": (12, 8), "PENDING": (20, 16)},
    "POOL_MAX": {"VALUE": (11, 0)},
    "POOL": {"FREE": (11, 0), "LENT": (27, 16)},
    "NODES_HI": {"": (15, 0)},
    "DESC0": {"FIRST_PRB": (8, 0), "NPRB": (24, 16)},
    "DESC1": {"NSYM": (3, 0), "L": (6, 4), "QM": (11, 8), "GROUP": (15, 12), "ORDER": (17, 16),
              "UNLIMITED": (20, 20), "STAT_EN": (21, 21), "SOFT": (22, 22), "POST": (23, 23), "F": (25, 24),
              "FA": (27, 26), "RADIUS": (30, 28)},
    "DESC2": {"AVG": (9, 0), "CAP": (25, 16)},
    "DESC3": {"CLIP": (6, 0), "ALLOC_NUM": (15, 8)},
    "STAT": {"NODES": (17, 0), "GRANT": (35, 18), "TAG": (39, 36), "EXH": (40, 40), "CAPL": (41, 41),
             "CUT": (42, 42), "ERAS": (43, 43), "ZDIAG": (44, 44), "NLIM": (45, 45), "DONE": (46, 46),
             "TAIL": (47, 47), "INDEX": (63, 48), "HARD": (95, 64), "ZAPR": (96, 96)},
}
ERR_BITS = {"BADDESC": 0, "QFULL": 1, "MISORDER": 2, "SHORT": 3, "NOTLAST": 4, "NLIM": 5, "POOLWR": 6,
            "AMISORDER": 7, "ASHORT": 8, "ANOTLAST": 9}
ERR_MASK = (1 << len(ERR_BITS)) - 1
CONSTANTS = {
    "ID_VALUE": 0x48534401, "CTRL_RESET": 0, "ERR_EN_RESET": 0, "POOL_MAX_RESET": 1024, "DESC_RESET": 0,
    "ERR_ALL": ERR_MASK, "POOL_MAX_MIN": 512, "POOL_MAX_MAX": 4095,
    "ORDER_NATURAL": 0, "ORDER_SORTED": 1, "ORDER_MIN_RESIDUAL": 2, "RADIUS_NONE": 0, "RADIUS_FIXED": 1,
    "DEFAULT_ORDER": 2, "DEFAULT_RADIUS": 4, "DEFAULT_F": 3, "DEFAULT_CLIP": 127, "DEFAULT_AVG": 64,
    "DEFAULT_CAP": 512, "MAX_PRB_END": 273, "MAX_NSYM": 14, "MAX_LAYERS": 4, "MAX_BUDGET": 512,
    "QUEUE_DEPTH": 16,
}
RADIUS_CODES = range(2, 8)  # adaptive codes, named by the header only

REG_ADDRESSES = {offset for offset, _ in REGISTERS.values()}
READ_ONLY = [offset for offset, access in REGISTERS.values() if access == "RO"]


def header_defines(path):
    """Every object-like #define of the header, evaluated. A value that does not evaluate fails the test."""
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    raw = {}
    for line in text.splitlines():
        found = re.match(r"\s*#\s*define\s+(\w+)(\(?)\s*(.*)$", line)
        if found and not found.group(2):
            raw[found.group(1)] = found.group(3).strip()
    values = {}

    def value_of(name):
        if name not in values:
            expression = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b", r"\1", raw[name])
            expression = re.sub(r"\([u]?int\d+_t\)", "", expression)
            expression = re.sub(r"\b(HSD_\w+)\b", lambda word: str(value_of(word.group(1))), expression)
            assert re.fullmatch(r"[\s0-9a-fA-FxX()<>|&~+\-*]*", expression), \
                f"header value of {name} not understood: {raw[name]}"
            values[name] = eval(expression) if expression else None
        return values[name]

    for name in raw:
        value_of(name)
    return values


def header_mismatches(path):
    """Compares the header with the register map above. Returns the mismatches and the number of names
    compared."""
    header = header_defines(path)
    checked = {"HSD_REGS_H"}
    wrong = []

    def expect(name, value):
        checked.add(name)
        if name not in header:
            wrong.append(f"{name} missing")
        elif header[name] != value:
            wrong.append(f"{name} is 0x{header[name]:x}, specified 0x{value:x}")

    for name, (offset, _) in REGISTERS.items():
        expect(f"HSD_{name}", offset)
    for register, fields in FIELDS.items():
        for field, (high, low) in fields.items():
            # The header gives the 128-bit status beat as two 64-bit words
            if register == "STAT" and low >= 64:
                high, low = high - 64, low - 64
            mask = ((1 << (high - low + 1)) - 1) << low
            if field and high == low and f"HSD_{register}_{field}_MASK" not in header:
                expect(f"HSD_{register}_{field}", mask)
            elif field:
                expect(f"HSD_{register}_{field}_MASK", mask)
                expect(f"HSD_{register}_{field}_SHIFT", low)
            else:
                expect(f"HSD_{register}_MASK", mask)
    for name, bit in ERR_BITS.items():
        expect(f"HSD_ERR_{name}", 1 << bit)
    for name, value in CONSTANTS.items():
        expect(f"HSD_{name}", value)
    adaptive = [name for name in header if name.startswith("HSD_RADIUS_") and name not in checked]
    if sorted(header[name] for name in adaptive) != list(RADIUS_CODES):
        wrong.append(f"adaptive radius codes {sorted(header[name] for name in adaptive)}, specified 2 to 7")
    checked.update(adaptive)
    unknown = sorted(set(header) - checked)
    if unknown:
        wrong.append(f"names the specification does not give: {unknown}")
    return wrong, len(checked)


@cocotb.test()
async def test_header_matches_map(dut):
    """The register header gives the specification's offsets, fields, error bits, reset values and limits, and
    nothing that the specification does not name."""
    wrong, compared = header_mismatches(Path(__file__).resolve().parents[2] / "sw" / "hsd_regs.h")
    for text in wrong:
        dut._log.error(text)
    assert not wrong, f"{len(wrong)} header mismatches, first: {wrong[0]}"
    dut._log.info(f"{compared} header names compared with the register map")


# APB HELPERS
async def access(env, addr, write=False, data=0):
    """One access that returns read data and pslverr without judging them."""
    return await env.apb._access(addr, write, data)


async def stage(env, desc):
    for offset, _, word in desc_writes(desc):
        await env.apb.write(offset, word)


async def push(env, desc):
    """Stages and pushes a descriptor. Returns pslverr of the push without judging it."""
    await stage(env, desc)
    return (await access(env, REG_PUSH, True, 1))[1]


def desc_writes(desc):
    return [(offset, True, word) for offset, word in zip((REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3),
                                                          desc.words())]


async def snapshot(env):
    return {offset: await env.apb.read(offset) for offset in sorted(REG_ADDRESSES - {REG_PUSH})}


def differences(before, after):
    return [f"0x{offset:03x}: 0x{before[offset]:08x} -> 0x{after[offset]:08x}"
            for offset in before if before[offset] != after[offset]]


async def expect_err(env, bits, events, where):
    err, count = await env.apb.read(REG_ERR), await env.apb.read(REG_ERR_COUNT)
    assert (err, count) == (bits, events), \
        f"{where}: ERR 0x{err:02x}, ERR_COUNT {count}, expected 0x{bits:02x} and {events}"


# ADDRESS DECODE
STAGED = Desc(nprb=2, layers=3, qm=6, group=6, order=2, radius=5, frac=1, avg=40, cap=300, clip=90, alloc_num=77)
UNALIGNED = (0x001, 0x002, 0x003, 0x005, 0x00D, 0x012, 0x017, 0x041, 0x046, 0x04B, 0x051, 0x052, 0x053)


@cocotb.test()
async def test_undefined_addresses(dut):
    """Every word address outside the map, and unaligned addresses inside it, read 0 without pslverr and ignore
    an all-ones write: no register changes, nothing is pushed and no error is counted."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        await stage(env, STAGED)
        await apb.write(REG_ERR_EN, 0x55)
        await env.push(Desc(layers=0), expect_error=True)
        before = await snapshot(env)
        assert before[REG_ERR] == ERR_BADDESC and before[REG_ERR_COUNT] == 1

        word_addresses = [addr for addr in range(0, 0x1000, 4) if addr not in REG_ADDRESSES]
        wrong = []
        for addr in word_addresses:
            for data in (0xFFFFFFFF, 0):
                _, error = await access(env, addr, True, data)
                if error:
                    wrong.append(f"write to 0x{addr:03x} raised pslverr")
            data, error = await access(env, addr)
            if data or error:
                wrong.append(f"read of 0x{addr:03x} gave 0x{data:08x}, pslverr {error}")
            if len(wrong) > 8:
                break
        after = await snapshot(env)
        wrong += [f"after writes to undefined words {text}" for text in differences(before, after)]
        assert not wrong, "; ".join(wrong[:8])
        dut._log.info(f"{len(word_addresses)} undefined word addresses read 0 and ignored writes")

        # Unaligned byte addresses are not in the map either
        for addr in UNALIGNED:
            _, error = await access(env, addr, True, 0xFFFFFFFF)
            data, read_error = await access(env, addr)
            if error or read_error or data:
                wrong.append(f"0x{addr:03x}: write pslverr {error}, read 0x{data:08x} pslverr {read_error}")
        after = await snapshot(env)
        wrong += [f"after writes to unaligned addresses {text}" for text in differences(before, after)]
        assert not wrong, "; ".join(wrong[:8])
        env.finish()
    await bounded(dut, body(), 40_000)


@cocotb.test()
async def test_read_only_and_w1c(dut):
    """Writes to read-only registers change nothing and raise no error, a read of PUSH pushes nothing, any
    write to PUSH pushes, and ERR clears only the bits written as one."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        await stage(env, STAGED)
        await apb.write(REG_POOL_MAX, 100, expect_error=True)
        await env.push(Desc(layers=0), expect_error=True)
        await stage(env, STAGED)
        before = await snapshot(env)
        assert before[REG_ERR] == ERR_BADDESC | ERR_POOLWR and before[REG_ERR_COUNT] == 2

        # Read-only registers
        wrong = []
        for offset in READ_ONLY:
            for data in (0xFFFFFFFF, 0, 0x5A5A5A5A):
                _, error = await access(env, offset, True, data)
                if error:
                    wrong.append(f"write 0x{data:08x} to read-only 0x{offset:03x} raised pslverr")
        wrong += [f"after writes to read-only registers {text}" for text in differences(before, await snapshot(env))]

        # PUSH is write-only, and a read must not push
        for _ in range(3):
            data, error = await access(env, REG_PUSH)
            if data or error:
                wrong.append(f"read of PUSH gave 0x{data:08x}, pslverr {error}")
        wrong += [f"after reads of PUSH {text}" for text in differences(before, await snapshot(env))]
        assert not wrong, "; ".join(wrong[:8])

        # Any write data pushes, and the staged descriptor stays
        for held, data in enumerate((0, 0xFFFFFFFF, 0x80000000), start=1):
            await apb.write(REG_PUSH, data)
            status = await apb.read(REG_STATUS)
            assert status == (1 | held << 8 | held << 16), f"STATUS 0x{status:08x} after {held} pushes"
        for offset, _, word in desc_writes(STAGED):
            assert await apb.read(offset) == word, f"DESC at 0x{offset:03x} changed by a push"

        # W1C: a one clears only a set bit, a zero clears nothing, and the count is not touched
        await apb.write(REG_ERR, 0)
        await expect_err(env, ERR_BADDESC | ERR_POOLWR, 2, "after writing 0 to ERR")
        await apb.write(REG_ERR, 0xFFFFFF80 | ERR_QFULL | ERR_MISORDER | ERR_SHORT | ERR_NOTLAST)
        await expect_err(env, ERR_BADDESC | ERR_POOLWR, 2, "after writing ones to clear ERR bits")
        await apb.write(REG_ERR, ERR_POOLWR)
        await expect_err(env, ERR_BADDESC, 2, "after clearing POOLWR")
        await apb.write(REG_ERR, 0xFFFFFFFF)
        await expect_err(env, 0, 2, "after clearing every bit")
        env.finish()
    await bounded(dut, body(), 20_000)


# DESCRIPTOR CHECKS
# Field values that the register widths allow but the checks refuse, sums that wrap in a field's width among them
BAD_DESCRIPTORS = {
    "PRB 256 + 256": dict(first_prb=256, nprb=256),
    "PRB 511 + 2": dict(first_prb=511, nprb=2),
    "PRB 300 + 1": dict(first_prb=300, nprb=1),
    "PRB 0 + 274": dict(first_prb=0, nprb=274),
    "PRB 0 + 511": dict(first_prb=0, nprb=511, group=12),
    "PRB 137 + 137": dict(first_prb=137, nprb=137),
    "seven layers": dict(layers=7, avg=7, cap=7),
    "QM 1": dict(qm=1),
    "QM 7": dict(qm=7),
    "QM 15": dict(qm=15),
    "group 0": dict(group=0),
    "group 3": dict(group=3),
    "group 15": dict(group=15),
    "AVG 0 with one layer": dict(layers=1, avg=0, cap=8),
    "AVG 513 CAP 512": dict(avg=513, cap=512),
    "AVG CAP 600": dict(avg=600, cap=600),
    "AVG CAP 1023": dict(avg=1023, cap=1023),
    "CAP 1023": dict(avg=64, cap=1023),
    "CAP 0": dict(avg=64, cap=0),
    "unlimited with AVG CAP 0": dict(unlimited=True, radius=1, avg=0, cap=0),
    "unlimited with CAP 1000": dict(unlimited=True, radius=1, avg=64, cap=1000),
    "unlimited with order 3": dict(unlimited=True, radius=1, order=3),
    "POST without SOFT": dict(post=True, apr_frac=3),
}
GOOD_DESCRIPTORS = {
    "PRB 136 + 137": dict(first_prb=136, nprb=137),
    "one layer AVG CAP 1": dict(layers=1, qm=2, avg=1, cap=1),
    "two layers AVG 2 CAP 512": dict(layers=2, qm=8, group=12, avg=2, cap=512),
    "three layers QM 6 group 6": dict(layers=3, qm=6, group=6, avg=3, cap=3),
    "unlimited with AVG L": dict(unlimited=True, radius=1, layers=4, avg=4, cap=512),
    "F 0 clip 127": dict(frac=0, clip=127),
    "F 3 clip 1 SOFT POST FA 3": dict(frac=3, clip=1, soft=True, post=True, apr_frac=3),
    "radius 0": dict(radius=0),
    "radius 3": dict(radius=3),
    "radius 4": dict(radius=4),
    "radius 5": dict(radius=5),
    "radius 6": dict(radius=6),
    "allocation 255": dict(alloc_num=255, stat_en=False),
    "order 1 with 14 symbols": dict(order=1, nsym=14),
    "AVG CAP 512 one PRB": dict(avg=512, cap=512),
    "PRB 272 + 1 group 12": dict(first_prb=272, nprb=1, group=12),
}


@cocotb.test()
async def test_push_limits(dut):
    """Field values at and past every push check, with sums that would wrap in the field width."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        wrong = []
        events = 0
        for name, fields in BAD_DESCRIPTORS.items():
            error = await push(env, Desc(**fields))
            err, count, status = (await apb.read(REG_ERR), await apb.read(REG_ERR_COUNT),
                                  await apb.read(REG_STATUS))
            events += 1
            if (error, err, count, status) != (1, ERR_BADDESC, events, 0):
                wrong.append(f"{name}: pslverr {error}, ERR 0x{err:02x}, ERR_COUNT {count} (expected {events}), "
                             f"STATUS 0x{status:08x}")
                events = count
            await apb.write(REG_ERR, 0x7F)
        assert len(GOOD_DESCRIPTORS) == QUEUE_DEPTH
        for held, (name, fields) in enumerate(GOOD_DESCRIPTORS.items(), start=1):
            error = await push(env, Desc(**fields))
            status = await apb.read(REG_STATUS)
            if error or status != (1 | held << 8 | held << 16):
                wrong.append(f"{name}: pslverr {error}, STATUS 0x{status:08x} with {held} pushed")
        await expect_err(env, 0, events, "after the good pushes")
        assert not wrong, f"{len(wrong)} wrong: " + "; ".join(wrong)
        env.finish()
    await bounded(dut, body(), 20_000)


# BACK-TO-BACK ACCESSES
@cocotb.test()
async def test_back_to_back(dut):
    """Accesses with no idle cycle between them, from the first cycle after reset on: POOL_MAX in and out of
    range, two pushes, a refused push and W1C clears, each checked by the access right after it."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        good = Desc(nprb=1, layers=2, qm=4, avg=16, cap=32, alloc_num=9)
        bad = replace(good, qm=3)
        held_one, held_two = 1 | 1 << 8 | 1 << 16, 1 | 2 << 8 | 2 << 16

        # (address, write, data) and the expected (read data, pslverr)
        steps = [
            ((REG_POOL_MAX, True, 3000), (0, 0)),
            ((REG_POOL_MAX, False, 0), (3000, 0)),
            ((REG_POOL, False, 0), (3000, 0)),
            ((REG_POOL_MAX, True, 4096), (0, 1)),
            ((REG_ERR, False, 0), (ERR_POOLWR, 0)),
            ((REG_POOL_MAX, False, 0), (3000, 0)),
            ((REG_ERR, True, ERR_POOLWR), (0, 0)),
            ((REG_ERR, False, 0), (0, 0)),
        ]
        steps += [(write, (0, 0)) for write in desc_writes(good)]
        steps += [
            ((REG_PUSH, True, 0), (0, 0)),
            ((REG_STATUS, False, 0), (held_one, 0)),
            ((REG_PUSH, True, 0), (0, 0)),
            ((REG_STATUS, False, 0), (held_two, 0)),
        ]
        steps += [((offset, False, 0), (word, 0)) for offset, _, word in desc_writes(good)]
        steps += [
            ((REG_DESC1, True, bad.words()[1]), (0, 0)),
            ((REG_PUSH, True, 0), (0, 1)),
            ((REG_ERR, False, 0), (ERR_BADDESC, 0)),
            ((REG_ERR_COUNT, False, 0), (2, 0)),
            ((REG_STATUS, False, 0), (held_two, 0)),
            ((REG_POOL_MAX, True, 1024), (0, 1)),
            ((REG_ERR, False, 0), (ERR_BADDESC | ERR_POOLWR, 0)),
            ((REG_ERR_COUNT, False, 0), (3, 0)),
            ((REG_ERR_EN, True, 0x7F), (0, 0)),
            ((REG_ERR_EN, False, 0), (0x7F, 0)),
            ((REG_CTRL, True, 1), (0, 0)),
            ((REG_CTRL, False, 0), (1, 0)),
        ]

        # Presented in the first cycle after reset
        watcher = env.spawn(release_edge(dut))
        await env.assert_reset(6)
        results = await env.apb.burst([transfer for transfer, _ in steps], first_edge=False)
        release = await watcher
        wrong = []
        for index, (((addr, write, data), want), (rdata, error, *_)) in enumerate(zip(steps, results)):
            if (rdata, error) != want:
                wrong.append(f"access {index}, {'write' if write else 'read'} 0x{addr:03x}: data 0x{rdata:x} "
                             f"pslverr {error}, expected 0x{want[0]:x} and {want[1]}")
        waits = [result[2] for result in results]
        assert waits[0] == 2 and results[0][3] == release + 3, \
            f"first access: {waits[0]} wait states, done at edge {results[0][3] - release} from the first edge " \
            f"after rst_n rose"
        assert not any(waits[1:]), f"wait states in back-to-back accesses: {waits}"
        assert not wrong, "; ".join(wrong)
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 1, "irq low with two ERR bits set and enabled"
        env.finish()
    await bounded(dut, body(), 20_000)


# ACCESS STARTED IN RESET
async def release_edge(dut):
    """The first rising clock edge at which rst_n is seen high after being seen low. The clock of a test starts
    wherever the test before it ended, so edges are counted at rising edges only."""
    seen_low = False
    while True:
        await RisingEdge(dut.clk)
        if not int(dut.rst_n.value):
            seen_low = True
        elif seen_low:
            return now()


async def access_in_reset(env, transfer, reset_cycles=8, lead=3):
    """Starts an access lead cycles into a reset of reset_cycles. Returns the access's result and its completion
    edge counted from the first rising edge after rst_n rose."""
    dut = env.dut
    watcher = env.spawn(release_edge(dut))
    resetter = env.spawn(env.assert_reset(reset_cycles))
    while not env.in_reset:
        await RisingEdge(dut.clk)
    if lead:
        await ClockCycles(dut.clk, lead)
    (rdata, error, _, edge, _), = await env.apb.burst([transfer])
    await resetter
    return rdata, error, edge - await watcher


@cocotb.test()
async def test_access_in_reset(dut):
    """An access whose setup and access phases start while rst_n is low waits until the block has left reset,
    completes once, and acts as it would after reset."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        await apb.write(REG_POOL_MAX, 2048)
        await apb.write(REG_ERR_EN, 0x7F)

        wrong = []

        def check(what, seen, expected):
            if seen != expected:
                wrong.append(f"{what}: {seen}, expected {expected}")

        # (data, pslverr, completion edge) with the edge counted from the first rising edge after rst_n rose, so
        # the block leaves reset at edge 2 and the access completes at edge 3
        data, error, edge = await access_in_reset(env, (REG_ID, False, 0))
        check("ID read started in reset", (hex(data), error, edge), (hex(ID_VALUE), 0, 3))

        _, error, edge = await access_in_reset(env, (REG_POOL_MAX, True, 3000))
        check("POOL_MAX write started in reset", (error, edge), (0, 3))
        check("POOL_MAX and P after it", (await apb.read(REG_POOL_MAX), await apb.read(REG_POOL)), (3000, 3000))
        check("ERR and ERR_COUNT after it", (await apb.read(REG_ERR), await apb.read(REG_ERR_COUNT)), (0, 0))

        # The reset descriptor has no layers, so the push is refused and counted once
        _, error, edge = await access_in_reset(env, (REG_PUSH, True, 1))
        check("push started in reset", (error, edge), (1, 3))
        check("ERR and ERR_COUNT after it", (await apb.read(REG_ERR), await apb.read(REG_ERR_COUNT)),
              (ERR_BADDESC, 1))
        check("STATUS and POOL_MAX after it", (await apb.read(REG_STATUS), await apb.read(REG_POOL_MAX)),
              (0, POOL_MAX_RESET))

        # A longer reset, and an access started in its first cycle
        _, error, edge = await access_in_reset(env, (REG_CTRL, True, 1), reset_cycles=30, lead=0)
        check("CTRL write started in reset", (error, edge), (0, 3))
        check("CTRL after it", await apb.read(REG_CTRL), 1)
        assert not wrong, "; ".join(wrong)
        env.finish()
    await bounded(dut, body(), 20_000)


@cocotb.test()
async def test_reset_in_access_phase(dut):
    """rst_n falls in the access phase of a write, a quarter cycle before the edge that would complete it. The
    access must not complete in reset, and completes once after it."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        wrong = []
        for addr, data, error_expected, check in (
                (REG_POOL_MAX, 3000, 0, (REG_POOL_MAX, 3000)),
                (REG_ERR_EN, 0x7F, 0, (REG_ERR_EN, 0x7F)),
                (REG_PUSH, 1, 1, (REG_ERR_COUNT, 1))):
            watcher = env.spawn(release_edge(dut))
            await RisingEdge(dut.clk)
            accessor = env.spawn(env.apb.burst([(addr, True, data)], first_edge=False))
            await RisingEdge(dut.clk)
            await env.assert_reset(6, delay_ps=CLK_PS // 4)
            (_, error, _, edge, _), = await accessor
            edge -= await watcher
            seen = await env.apb.read(check[0])
            if (error, edge, seen) != (error_expected, 3, check[1]):
                wrong.append(f"write of 0x{data:x} to 0x{addr:03x}: pslverr {error}, completed at edge {edge} after "
                             f"the release, 0x{check[0]:03x} reads 0x{seen:x}; expected pslverr "
                             f"{error_expected}, edge 3, 0x{check[1]:x}")
        assert not wrong, "; ".join(wrong)
        env.finish()
    await bounded(dut, body(), 20_000)


# RANDOM ACCESSES AGAINST A REGISTER MODEL
DESC_MASKS = (0x01FF01FF, 0x7FF3FF7F, 0x03FF03FF, 0x0000FF7F)


def desc_fields_ok(words):
    """The push checks of the specification on the four staged words."""
    first, nprb = words[0] & 0x1FF, (words[0] >> 16) & 0x1FF
    nsym, layers, qm, group = words[1] & 0xF, (words[1] >> 4) & 7, (words[1] >> 8) & 0xF, (words[1] >> 12) & 0xF
    order, frac = (words[1] >> 16) & 3, (words[1] >> 24) & 3
    soft, post = (words[1] >> 22) & 1, (words[1] >> 23) & 1
    avg, cap = words[2] & 0x3FF, (words[2] >> 16) & 0x3FF
    clip = words[3] & 0x7F
    return (1 <= layers <= 4 and qm in (2, 4, 6, 8) and group in (4, 6, 12)
            and 1 <= nprb and first + nprb <= 273 and 1 <= nsym <= 14
            and 12 * nprb % max(group, 1) == 0 and order in (0, 1, 2)
            and layers <= avg <= cap <= 512 and 1 <= clip <= 127 and frac <= 3 and (soft or not post))


class RegisterModel:
    """The register map with the block idle and no input, so that only APB accesses change it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ctrl = self.err = self.err_en = self.err_count = self.held = 0
        self.pool_max = POOL_MAX_RESET
        self.desc = [0, 0, 0, 0]

    @property
    def irq(self):
        return int(bool(self.err & self.err_en))

    def read(self, addr):
        return {
            REG_ID: ID_VALUE, REG_CTRL: self.ctrl, REG_ERR: self.err, REG_ERR_EN: self.err_en,
            REG_STATUS: int(self.held > 0) | self.held << 8 | self.held << 16,
            REG_POOL_MAX: self.pool_max, REG_POOL: self.pool_max, REG_ERR_COUNT: self.err_count,
            REG_DESC0: self.desc[0], REG_DESC1: self.desc[1], REG_DESC2: self.desc[2], REG_DESC3: self.desc[3],
        }.get(addr, 0)

    def write(self, addr, data):
        """Applies a write and returns the pslverr it must give."""
        events = 0
        if addr == REG_CTRL:
            self.ctrl = data & 1
        elif addr == REG_ERR:
            self.err &= ~data
        elif addr == REG_ERR_EN:
            self.err_en = data & ERR_MASK
        elif addr in (REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3):
            index = (addr - REG_DESC0) // 4
            self.desc[index] = data & DESC_MASKS[index]
        elif addr == REG_POOL_MAX:
            if self.held == 0 and 512 <= data <= 4095:
                self.pool_max = data
            else:
                self.err |= ERR_POOLWR
                events = 1
        elif addr == REG_PUSH:
            if not desc_fields_ok(self.desc):
                self.err |= ERR_BADDESC
                events += 1
            if self.held == QUEUE_DEPTH:
                self.err |= ERR_QFULL
                events += 1
            if not events:
                self.held += 1
        self.err_count += events
        return int(events > 0)


def random_desc_word(rng, index):
    """Staged words near the limits of the push checks, or those of a good descriptor."""
    if rng.random() < 0.6:
        return Desc(**rng.choice(list(GOOD_DESCRIPTORS.values()))).words()[index]
    if index == 0:
        first = rng.choice((0, 1, 136, 200, 272, 273, 300, 511, rng.randrange(512)))
        nprb = rng.choice((0, 1, 2, 73, 137, 272, 273, 274, 511, rng.randrange(512)))
        return first | nprb << 16 | rng.getrandbits(32) & ~DESC_MASKS[0] * rng.randrange(2)
    if index == 1:
        fields = (rng.choice((0, 1, 14, 15)), rng.choice((0, 1, 2, 4, 5, 7)), rng.choice((2, 4, 6, 8, 0, 3, 15)),
                  rng.choice((4, 6, 12, 0, 5, 8)), rng.choice((0, 1, 2, 3)), rng.getrandbits(1),
                  rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(2),
                  rng.getrandbits(2), rng.getrandbits(3))
        shifts = (0, 4, 8, 12, 16, 20, 21, 22, 23, 24, 26, 28)
        return sum(value << shift for value, shift in zip(fields, shifts))
    if index == 2:
        avg = rng.choice((0, 1, 3, 4, 5, 64, 511, 512, 513, 1023))
        cap = rng.choice((avg, avg + 1, 512, 513, 1023, max(avg - 1, 0))) & 0x3FF
        return avg | cap << 16
    return rng.choice((0, 1, 64, 127)) | rng.getrandbits(8) << 8 | rng.getrandbits(32) & ~DESC_MASKS[3] * \
        rng.randrange(2)


def random_access(rng, model):
    """One access, weighted toward pushes, the staged descriptor, POOL_MAX and ERR."""
    choice = rng.random()
    if choice < 0.25:
        index = rng.randrange(4)
        return (REG_DESC0 + 4 * index, True, random_desc_word(rng, index))
    if choice < 0.4:
        return (REG_PUSH, True, rng.getrandbits(32))
    if choice < 0.47:
        return (REG_POOL_MAX, True, rng.choice((511, 512, 1024, 4095, 0, rng.randrange(4096))))
    if choice < 0.52:
        return (REG_ERR, True, rng.getrandbits(11) & rng.getrandbits(11))
    if choice < 0.57:
        return (rng.choice((REG_ERR_EN, REG_CTRL)), True, rng.getrandbits(32))
    if choice < 0.6:
        return (rng.choice([REG_ID, REG_STATUS, REG_POOL, REG_ERR_COUNT, REG_ZAPR_COUNT, 0x058, 0x0FC, 0x844]), True,
                rng.getrandbits(32))
    return (rng.choice(sorted(REG_ADDRESSES) + [0x058, 0x400, 0x804]), False, 0)


@cocotb.test()
async def test_random_accesses(dut):
    """Random bursts of back-to-back accesses with the block idle, with resets between them, against a register
    model written from the specification: read data, pslverr, wait states and irq of every access."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        rng = random.Random(env.seed + 23)
        model = RegisterModel()
        wrong = []
        accesses = refused = most_held = 0
        while accesses < 3000 and len(wrong) < 10:
            after_reset = rng.random() < 0.02
            if after_reset:
                model.reset()
                await env.assert_reset(rng.randrange(1, 8))
            transfers = [random_access(rng, model) for _ in range(rng.randrange(1, 12))]
            results = await env.apb.burst(transfers, first_edge=not after_reset)
            for position, ((addr, write, data), (rdata, error, waits, _, irq)) in enumerate(zip(transfers,
                                                                                             results)):
                where = f"access {accesses}, {'write' if write else 'read'} 0x{addr:03x}"
                want_waits = 2 if after_reset and position == 0 else 0
                if irq != model.irq:
                    wrong.append(f"{where}: irq {irq}, ERR 0x{model.err:02x} ERR_EN 0x{model.err_en:02x}")
                if write:
                    expected = (0, model.write(addr, data))
                    refused += expected[1]
                else:
                    expected = (model.read(addr), 0)
                if (rdata, error) != expected:
                    wrong.append(f"{where} of 0x{data:08x}: data 0x{rdata:08x} pslverr {error}, expected "
                                 f"0x{expected[0]:08x} and {expected[1]}")
                if waits != want_waits:
                    wrong.append(f"{where}: {waits} wait states, expected {want_waits}")
                accesses += 1
                most_held = max(most_held, model.held)
            if rng.random() < 0.3:
                await ClockCycles(dut.clk, rng.randrange(1, 4))
        dut._log.info(f"{accesses} accesses, {refused} refused, at most {most_held} entries held")
        assert not wrong, f"{len(wrong)} wrong, first: " + "; ".join(wrong[:5])
        assert refused > 100 and most_held == QUEUE_DEPTH
        env.finish()
    await bounded(dut, body(), 60_000)


# INTERRUPT
@cocotb.test()
async def test_irq_walk(dut):
    """Six ERR bits set by their own events, then a random walk of ERR_EN writes, W1C clears and new refused
    accesses. irq is compared with ERR and ERR_EN in the access phase of every ERR read and after every write."""
    async def body():
        env = Env(dut)
        await env.start()
        apb = env.apb
        rng = random.Random(env.seed + 11)

        # A stray beat, a short symbol and a missing tlast
        alloc = env.make(Desc(nprb=1, nsym=3, layers=1, qm=2, avg=4, cap=8, alloc_num=3), snr_db=20)
        short_symbol(alloc, position_of(alloc, 5))
        missing_tlast(alloc, 1)
        stray = [Beat(0x1111, KIND_RX, 0)]
        view = apply_view([alloc], stray + alloc.beats)
        assert (view.short, view.notlast, view.misorder_events) == (1, 1, 1)
        await env.submit(alloc)
        await env.driver.send(stray)
        await env.send(alloc)
        await env.drain()
        events = 3
        await expect_err(env, ERR_MISORDER | ERR_SHORT | ERR_NOTLAST, events, "after the stream errors")
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 0, "irq high with ERR_EN at 0"

        # Refused accesses, the queue filled with the block disabled
        await apb.write(REG_CTRL, 0)
        await env.push(Desc(qm=3), expect_error=True)
        await apb.write(REG_POOL_MAX, 300, expect_error=True)
        for index in range(QUEUE_DEPTH):
            await env.push(Desc(alloc_num=index))
        await env.push(Desc(), expect_error=True)
        events += 3
        err = ERR_BADDESC | ERR_QFULL | ERR_MISORDER | ERR_SHORT | ERR_NOTLAST | ERR_POOLWR
        await expect_err(env, err, events, "after the refused accesses")

        enable = 0
        wrong = []
        levels = set()
        # A bad push on the full queue is two events
        refusals = {ERR_BADDESC | ERR_QFULL: (REG_PUSH, Desc(qm=3)), ERR_QFULL: (REG_PUSH, Desc()),
                    ERR_POOLWR: (REG_POOL_MAX, None)}
        for step in range(80):
            choice = rng.random()
            if choice < 0.4:
                value = rng.getrandbits(32)
                await apb.write(REG_ERR_EN, value)
                enable = value & ERR_MASK
                what = f"ERR_EN 0x{value:08x}"
            elif choice < 0.7:
                value = rng.getrandbits(7) & rng.getrandbits(7)
                await apb.write(REG_ERR, value)
                err &= ~value
                what = f"W1C 0x{value:02x}"
            else:
                bit = rng.choice(list(refusals))
                offset, desc = refusals[bit]
                if desc is None:
                    await apb.write(offset, rng.choice((0, 511, 4096)), expect_error=True)
                else:
                    await env.push(desc, expect_error=True)
                err |= bit
                events += bin(bit).count("1")
                what = f"refused access for bit 0x{bit:02x}"
            await FallingEdge(dut.clk)
            if int(dut.irq.value) != int(bool(err & enable)) and not what.startswith("refused"):
                wrong.append(f"step {step}, {what}: irq {int(dut.irq.value)} in the next cycle with ERR "
                             f"0x{err:02x}, ERR_EN 0x{enable:02x}")
            (seen, _, _, _, irq), = await env.apb.burst([(REG_ERR, False, 0)])
            if seen != err:
                wrong.append(f"step {step}, {what}: ERR 0x{seen:02x}, expected 0x{err:02x}")
                err = seen
            levels.add(irq)
            if irq != int(bool(seen & enable)):
                wrong.append(f"step {step}, {what}: irq {irq} while ERR reads 0x{seen:02x}, ERR_EN 0x{enable:02x}")
        assert not wrong, f"{len(wrong)} wrong, first: " + "; ".join(wrong[:4])
        assert levels == {0, 1}, f"irq seen only at {levels} in the walk"
        await expect_err(env, err, events, "after the walk")
        env.finish()
    await bounded(dut, body(), 60_000)


# DESCRIPTOR QUEUE
@cocotb.test()
async def test_queue_life(dut):
    """STATUS through a queue's life: pending before and after the first beat, held until the last RE leaves,
    full and one more, and pushes while the queue drains and the tags wrap. Refused pushes come between good
    ones and must take no tag."""
    async def body():
        env = Env(dut)
        await env.start(enable=False)
        apb = env.apb
        allocs = [env.make(Desc(nprb=1, layers=1 + index % 2, qm=2 + 2 * (index % 2), avg=4, cap=16,
                                unlimited=not index % 3, stat_en=bool(index % 3), alloc_num=10 + index),
                           snr_db=15)
                  for index in range(22)]
        events = 0

        async def submit(alloc):
            nonlocal events
            if alloc.desc.alloc_num % 4 == 0:
                await env.push(replace(alloc.desc, group=5), expect_error=True)
                events += 1
            await env.submit(alloc)

        async def status():
            word = await apb.read(REG_STATUS)
            return word & 1, (word >> 8) & 0x1F, (word >> 16) & 0x1F

        for alloc in allocs[:3]:
            await submit(alloc)
        assert await status() == (1, 3, 3), "STATUS with three entries pushed"

        # The first allocation is taken whole while the sinks hold its output
        env.llr.set_ready(hold=True)
        env.stat.set_ready(hold=True)
        await apb.write(REG_CTRL, 1)
        await env.send(allocs[0])
        await ClockCycles(dut.clk, 200)
        assert await status() == (1, 3, 2), "STATUS with the first allocation taken and its output held"
        env.llr.set_ready()
        env.stat.set_ready()
        waited = 0
        while env.sb.llr_done < 1:
            await ClockCycles(dut.clk, 16)
            waited += 16
            assert waited < 5000, "the first allocation never left"
        await ClockCycles(dut.clk, 20)
        assert await status() == (1, 2, 2), "STATUS after the first allocation left"

        # Full, and one more refused
        for alloc in allocs[3:17]:
            await submit(alloc)
        assert await status() == (1, 16, 16), "STATUS with the queue full"
        await env.push(allocs[17].desc, expect_error=True)
        await env.push(replace(allocs[17].desc, qm=0), expect_error=True)
        events += 3
        await expect_err(env, ERR_BADDESC | ERR_QFULL, events, "after pushes on the full queue")

        # The rest pushed while the queue drains, the tags past 15
        async def sender():
            for alloc in allocs[1:]:
                while alloc.tag < 0:
                    await ClockCycles(dut.clk, 8)
                await env.send(alloc)

        task = env.spawn(sender())
        for alloc in allocs[17:]:
            while (await status())[1] >= QUEUE_DEPTH:
                await ClockCycles(dut.clk, 16)
            await submit(alloc)
        await task
        await env.drain()
        assert await status() == (0, 0, 0), "STATUS with every allocation gone"
        assert [alloc.tag for alloc in allocs[-6:]] == [0, 1, 2, 3, 4, 5]
        env.finish()
        await env.check_counters(err_events=events, err_bits=ERR_BADDESC | ERR_QFULL)
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_push_meets_completion_below_full(dut):
    """A good push lands on each cycle around the completion of the oldest of five allocations: it is taken, and
    the queue holds five entries afterwards, whichever came first."""
    async def body():
        env = Env(dut)
        await env.start()
        fill = 5
        pushes, reads = {}, {}

        async def push_now():
            return (await access(env, REG_PUSH, True, 1))[1]

        async def held_now():
            return await env.queue_held()

        for offset in range(12):
            distance, error = await completion_trial(env, offset, fill, push_now)
            pushes[distance] = (error, await env.apb.read(REG_STATUS))
            distance, held = await completion_trial(env, offset, fill, held_now)
            reads[distance] = held
        await env.reset()
        env.log.info(f"STATUS.HELD by distance from the tlast transfer {sorted(reads.items())}")
        assert set(reads.values()) == {fill, fill - 1}, f"the trials missed the completion: {reads}"
        freed = min(distance for distance, held in reads.items() if held == fill - 1)
        assert freed in pushes, f"no push met the completion at distance {freed}: {sorted(pushes)}"
        expected = (0, 1 | fill << 8 | fill << 16)
        wrong = {distance: (error, hex(status)) for distance, (error, status) in pushes.items()
                 if (error, status) != expected}
        assert not wrong, f"pslverr and STATUS after the push by distance from tlast: {wrong}, expected " \
                          f"(0, {hex(expected[1])}) at every distance"
        env.finish()
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_push_meets_flagged_beat(dut):
    """The flagged first beat of a new allocation lands on each cycle around the push of its descriptor. In the
    cycle of the push or before it, the beat is compared with the older descriptor alone and dropped with its
    followers. From the next cycle on it skips the older descriptor and starts its own allocation."""
    async def body():
        env = Env(dut)
        await env.start()
        distances = []
        wrong = []
        for delay in range(6):
            await env.reset()
            await env.apb.write(REG_CTRL, 1)
            older = env.make(Desc(nprb=1, layers=1, qm=2, avg=4, cap=8, alloc_num=1), snr_db=20)
            newer = env.make(Desc(nprb=1, layers=2, qm=4, avg=8, cap=16, alloc_num=2), snr_db=20)
            await env.submit(older)
            await stage(env, newer.desc)

            async def offer():
                await ClockCycles(dut.clk, delay)
                await env.driver.send(newer.beats[:1], newer)

            await RisingEdge(dut.clk)
            sender = env.spawn(offer())
            error = (await access(env, REG_PUSH, True, 1))[1]
            push_edge = env.apb.last_edge
            env.sb.expect(newer)
            await sender
            distance = newer.beat_cycles[0] - push_edge
            distances.append(distance)
            if distance <= 0:
                await env.driver.send(newer.beats[1:], newer)
                await env.send(newer)
                events = len(newer.beats) + 1
            else:
                await env.driver.send(newer.beats[1:], newer)
                events = 1
            apply_view([older, newer], newer.beats)
            assert older.erased and not newer.erased
            await env.drain()
            err, count = await env.apb.read(REG_ERR), await env.apb.read(REG_ERR_COUNT)
            if (error, err, count) != (0, ERR_MISORDER, events):
                wrong.append(f"beat {distance} cycles after the push: pslverr {error}, ERR 0x{err:02x}, "
                             f"ERR_COUNT {count}, expected 0x{ERR_MISORDER:02x} and {events}")
        env.log.info(f"flagged beat by distance from the push: {distances}")
        assert 0 in distances and 1 in distances, f"no beat met the push: {distances}"
        env.finish()
        assert not wrong, "; ".join(wrong)
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_pool_at_minimum(dut):
    """POOL_MAX at the register's lower limit of 512 while one RE in eight, at 4 dB among REs at 22 dB, borrows,
    with the pool read every 50 cycles, then a low-cap allocation: every output as the model gives it, within
    the latency bound."""
    async def body():
        env = Env(dut)
        await env.start(pool_max=512)
        desc = Desc(nprb=4, nsym=2, layers=4, qm=6, avg=64, cap=512, alloc_num=80)
        hard = set(range(3, desc.num_re, 8))
        allocs = [env.make(desc, snr_db=22,
                           re_fn=lambda index, re: env.source.renoise(desc, re, 4) if index in hard else re),
                  env.make(Desc(nprb=1, layers=4, qm=6, avg=32, cap=32, alloc_num=81), snr_db=14)]
        env.spawn(env.pool_watch(50))
        await env.run(allocs)
        env.finish()
        await env.check_counters(err_events=0, err_bits=0)
        await env.check_pool_idle()
        borrowed = sum(stat["grant"] > desc.avg for stat in allocs[0].stat)
        dut._log.info(f"{borrowed} REs borrowed, worst latency {env.sb.latency_max} cycles, "
                      f"{len(env.pool_reads)} pool reads")
        assert borrowed, "no RE borrowed from the pool"
    await bounded(dut, body(), 200_000)


# INPUT STREAM CONTROL
@cocotb.test()
async def test_flag_not_first_column(dut):
    """Flagged beats that are not column 0 of symbol 0 start nothing, before an allocation and inside one."""
    async def body():
        env = Env(dut)
        await env.start()
        first = env.make(Desc(nprb=1, layers=2, qm=4, avg=16, cap=32, alloc_num=60), snr_db=18)
        cut = env.make(Desc(nprb=1, nsym=2, layers=3, qm=2, group=6, avg=16, cap=32, alloc_num=61), snr_db=18)
        last = env.make(Desc(nprb=1, layers=4, qm=4, avg=32, cap=64, alloc_num=62), snr_db=18)
        flag = 1 << 7

        def flagged(kind, sym, number):
            return Beat(0x2222, kind | sym << 3 | flag | number << 8, 0)

        before = [flagged(1, 0, 60), flagged(0, 1, 60), flagged(KIND_RX, 0, 60), flagged(0, 0, 99)]
        position = position_of(cut, 4) + 1
        inside = cut.beats[:position] + [flagged(1, 0, 62)] + cut.beats[position:]
        allocs = [first, cut, last]
        steps = [("flagged beats that start nothing", None, before), ("allocation 60", first, first.beats),
                 ("allocation 61 with a flagged column 1", cut, inside), ("allocation 62", last, last.beats)]
        view = apply_view(allocs, before + first.beats + inside + last.beats)
        assert view.started == [True, True, True] and view.closed_running == 1 and view.short == 0
        assert not first.erased and not last.erased and cut.erased
        for alloc in allocs:
            await env.submit(alloc)
        await send_steps(env, allocs, steps)
        await finish_with_misorder(env, view.misorder_events)
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_skip_whole_queue(dut):
    """With 16 entries held, the first beat of the newest allocation skips the other 15, whose 1,440 REs leave
    erased in order ahead of its own, which keep the latency bound. A flagged beat that repeats the number of the allocation it closes
    then matches nothing and counts two."""
    async def body():
        env = Env(dut)
        await env.start()
        skipped = [env.make(Desc(nprb=4, nsym=2, layers=1 + index % 4, qm=2 * (1 + index % 4), group=4,
                                 avg=16, cap=64, alloc_num=110 + index), snr_db=15)
                   for index in range(QUEUE_DEPTH - 1)]
        last = env.make(Desc(nprb=1, nsym=2, layers=2, qm=4, avg=16, cap=64, alloc_num=130), snr_db=15)
        cut_after = position_of(last, 13)
        repeat = [Beat(0x3333, 1 << 7 | 130 << 8, 0)]
        beats = last.beats[:cut_after + 1] + repeat
        allocs = skipped + [last]
        view = apply_view(allocs, beats)
        assert sum(view.skipped) == QUEUE_DEPTH - 1 and view.closed_running == 1 and view.dropped == 1
        for alloc in allocs:
            await env.submit(alloc)
        assert await env.queue_held() == QUEUE_DEPTH
        await send_steps(env, allocs, [("the skipping allocation", last, beats[:-1]),
                                       ("a flagged beat with its number", None, repeat)])
        await finish_with_misorder(env, view.misorder_events)
        dut._log.info(f"{sum(len(alloc.erased) for alloc in allocs)} REs erased, "
                      f"{view.misorder_events} MISORDER events")
    await bounded(dut, body(), 100_000)


@cocotb.test()
async def test_flag_with_nothing_pending(dut):
    """The flagged first beat of an allocation whose descriptor has not been pushed closes the open allocation
    while no other descriptor is pending, so it matches nothing: two MISORDER events, and the beat is dropped
    with the 17 beats behind it. A descriptor with its number pushed 300 cycles later must take the data of the
    next flagged beat of that number, not the stale beats."""
    async def body():
        env = Env(dut)
        await env.start()
        opened = env.make(Desc(nprb=1, nsym=2, layers=2, qm=4, avg=16, cap=64, alloc_num=130), snr_db=15)
        shape = dict(nprb=1, layers=2, qm=4, avg=16, cap=64, alloc_num=99)
        stale = env.make(Desc(**shape), snr_db=15)
        fresh = env.make(Desc(**shape), snr_db=15)
        cut = opened.beats[:position_of(opened, 13) + 1]
        close_view = apply_view([opened], cut + stale.beats[:1])
        assert (close_view.closed_running, close_view.dropped) == (1, 1)
        events = ingest_view([opened.desc], cut + stale.beats).misorder_events

        await env.submit(opened)
        await env.driver.send(cut, opened)

        async def source():
            await env.driver.send(stale.beats)
            await env.driver.send(fresh.beats, fresh)

        env.spawn(source())
        await ClockCycles(dut.clk, 300)
        closed = await env.apb.read(REG_ERR_COUNT)
        await env.submit(fresh)
        await env.drain()
        count = await env.apb.read(REG_ERR_COUNT)
        dut._log.info(f"ERR_COUNT {closed} after the close, {count} at the end, expected {close_view.misorder_events} "
                      f"and {events}")
        env.finish()
        assert (closed, count) == (close_view.misorder_events, events), \
            f"ERR_COUNT {closed} after the close and {count} at the end, expected {close_view.misorder_events} " \
            f"and {events}"
    await bounded(dut, body(), 60_000)


@cocotb.test()
async def test_enable_toggled_under_traffic(dut):
    """CTRL.ENABLE toggled every 1 to 24 cycles by back-to-back bursts that also read STATUS, ERR and the
    counters, under random source gaps and sink stalls, across allocations of every layer count. Every output
    must be as the model gives it, and no error is counted."""
    async def body():
        env = Env(dut)
        await env.start()
        rng = random.Random(env.seed + 31)
        env.driver.p_gap = 0.2
        env.llr.set_ready(0.7)
        env.stat.set_ready(0.8)
        plan = [(1, 2, 4), (2, 4, 6), (3, 6, 12), (4, 8, 4), (4, 4, 6), (2, 8, 12), (1, 6, 4), (3, 2, 4)]
        allocs = [env.make(Desc(nprb=1 + index % 2, nsym=1 + index % 3, layers=layers, qm=qm, group=group,
                                avg=max(layers, 32), cap=128, alloc_num=90 + index), snr_db=16)
                  for index, (layers, qm, group) in enumerate(plan)]
        done = False
        toggles = 0

        async def toggler():
            nonlocal toggles
            while not done:
                reads = [(rng.choice((REG_STATUS, REG_ERR, REG_RE_COUNT, REG_POOL)), False, 0)
                         for _ in range(rng.randrange(3))]
                await env.apb.burst(reads + [(REG_CTRL, True, 0)] + reads + [(REG_CTRL, True, 1)])
                toggles += 1
                await ClockCycles(dut.clk, rng.randrange(1, 25))

        task = env.spawn(toggler())
        await env.run(allocs, drain=False)
        await env.drain()
        done = True
        await task
        env.finish()
        dut._log.info(f"ENABLE cleared and set {toggles} times")
        assert toggles > 50
        await env.check_counters(err_events=0, err_bits=0)
    await bounded(dut, body(), 200_000)


@cocotb.test()
async def test_disable_mid_allocation(dut):
    """CTRL.ENABLE cleared in the middle of an allocation stops the input from the next cycle, keeps the entry
    held and the block busy, and the allocation completes exactly once it is set again."""
    async def body():
        env = Env(dut)
        await env.start()
        apb = env.apb
        alloc = env.make(Desc(nprb=2, nsym=2, layers=4, qm=4, avg=32, cap=64, alloc_num=70), snr_db=16)
        await env.submit(alloc)
        sender = env.spawn(env.send(alloc))
        await ClockCycles(dut.clk, 120)
        await apb.write(REG_CTRL, 0)
        off_edge = apb.last_edge
        taken = len(alloc.beat_cycles)
        assert 0 < taken < len(alloc.beats), f"{taken} beats taken when ENABLE was cleared"
        await apb.write(REG_POOL_MAX, 2048, expect_error=True)
        await ClockCycles(dut.clk, 600)
        status = await apb.read(REG_STATUS)
        assert len(alloc.beat_cycles) == taken and alloc.beat_cycles[-1] <= off_edge, \
            f"beats taken after ENABLE was cleared at edge {off_edge}: {alloc.beat_cycles[taken - 2:]}"
        assert status == (1 | 1 << 8), f"STATUS 0x{status:08x} with the allocation stopped"
        await apb.write(REG_CTRL, 1)
        await sender
        await env.drain()
        env.finish()
        await env.check_counters(err_events=1, err_bits=ERR_POOLWR)
    await bounded(dut, body(), 60_000)
