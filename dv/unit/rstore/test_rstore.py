import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import hsd_pack as hp

PERIOD_NS = 2.604
MAX_LAYERS = hp.param("MAX_LAYERS")
ENTRIES = hp.param("RSTORE_ENTRIES")


def rand_signed(rng, width):
    return rng.randint(-(1 << (width - 1)), (1 << (width - 1)) - 1)


def random_entry(rng, grp):
    entry = hp.zero("rentry_t")
    layers = rng.randint(1, MAX_LAYERS)
    entry.update(grp=grp, layers=layers, sh=rng.randrange(16), zdiag=rng.randrange(16),
                 order=[rng.randrange(MAX_LAYERS) for _ in range(MAX_LAYERS)])
    for k in range(MAX_LAYERS):
        entry["r"][k][k] = {"re": rng.randrange(1 << 18), "im": 0}
        for j in range(k + 1, MAX_LAYERS):
            entry["r"][k][j] = {"re": rand_signed(rng, 20), "im": rand_signed(rng, 20)}
    return entry


class Store:
    """Cycle model of the R store ports, checked against the design every cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.held = [False] * ENTRIES
        self.content = [None] * ENTRIES
        self.offer = None
        self.read_expect = None
        self.writes = 0
        self.reads = 0
        self.releases = 0
        self.blocked = 0

    def idle(self):
        dut = self.dut
        dut.qr_rstore_valid.value = 0
        dut.qr_rstore_entry.value = 0
        dut.dispatch_rstore_rd_en.value = 0
        dut.dispatch_rstore_rd_grp.value = 0
        dut.dispatch_rstore_release.value = 0
        dut.dispatch_rstore_release_grp.value = 0

    def clear(self):
        self.held = [False] * ENTRIES
        self.offer = None
        self.read_expect = None

    async def step(self, write_rate, read_rate, release_rate, running=True):
        dut = self.dut
        rng = self.rng
        held = [g for g in range(ENTRIES) if self.held[g]]

        # QR side keeps its offer until it is taken
        if self.offer is None and rng.random() < write_rate:
            free = [g for g in range(ENTRIES) if not self.held[g]]
            grp = rng.choice(free) if free and rng.random() < 0.8 else rng.randrange(ENTRIES)
            self.offer = random_entry(rng, grp)
        dut.qr_rstore_valid.value = int(self.offer is not None)
        dut.qr_rstore_entry.value = hp.pack("rentry_t", self.offer) if self.offer else 0

        # Dispatcher reads and releases only held entries
        read = rng.choice(held) if held and rng.random() < read_rate else None
        release = rng.choice(held) if held and rng.random() < release_rate else None
        dut.dispatch_rstore_rd_en.value = int(read is not None)
        dut.dispatch_rstore_rd_grp.value = read or 0
        dut.dispatch_rstore_release.value = int(release is not None)
        dut.dispatch_rstore_release_grp.value = release or 0

        await ReadOnly()
        if self.read_expect is not None:
            got = hp.unpack("rentry_t", dut.rstore_dispatch_rd_data.value.to_unsigned())
            assert got == self.read_expect, f"read data {got} != {self.read_expect}"
            self.reads += 1
        ready = int(dut.rstore_qr_ready.value) == 1
        if self.offer is not None and running:
            assert ready == (not self.held[self.offer["grp"]]), f"ready {ready} for entry {self.offer['grp']}"
        if not running:
            assert not ready, "ready before the store runs"
        fire = self.offer is not None and ready
        self.read_expect = self.content[read] if read is not None else None
        await RisingEdge(dut.clk)

        if fire:
            self.held[self.offer["grp"]] = True
            self.content[self.offer["grp"]] = self.offer
            self.offer = None
            self.writes += 1
        elif self.offer is not None:
            self.blocked += 1
        if release is not None:
            self.held[release] = False
            self.releases += 1


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    await reset(dut)


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await ReadOnly()
        assert int(dut.rstore_qr_ready.value) == 0, "ready in reset"
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def ownership_random(dut):
    """Writes, reads and releases at random; entries are written only when free and read back intact."""
    rng = random.Random(cocotb.RANDOM_SEED)
    store = Store(dut, rng)
    store.idle()
    await start(dut)
    await store.step(0.0, 0.0, 0.0, running=False)
    for phase in ((0.9, 0.5, 0.1), (0.5, 0.7, 0.4), (0.9, 0.3, 0.05), (0.3, 0.8, 0.6)):
        for _ in range(1500):
            await store.step(*phase)
    dut._log.info("%d writes, %d reads, %d releases, %d cycles with a write held back", store.writes,
                  store.reads, store.releases, store.blocked)
    assert store.writes > 1000 and store.reads > 1000 and store.blocked > 100


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset frees every entry, and a write offered in the first cycle after it is taken once the store runs."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    store = Store(dut, rng)
    store.idle()
    await start(dut)
    await store.step(0.0, 0.0, 0.0, running=False)
    for _ in range(300):
        await store.step(0.9, 0.5, 0.05)
    assert any(store.held), "reset did not fall with entries held"
    store.idle()
    await reset(dut)
    store.clear()
    before = store.writes
    await store.step(1.0, 0.0, 0.0, running=False)
    await store.step(1.0, 0.0, 0.0)
    assert store.writes == before + 1, "first write after reset not taken"
    for _ in range(300):
        await store.step(1.0, 0.5, 0.2)
    assert store.writes - before > ENTRIES
