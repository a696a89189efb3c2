import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import hsd_pack as hp

ROB_SLOTS = 512


def random_record(rng, slot):
    rec = hp.unpack("rob_rec_t", rng.getrandbits(hp.width("rob_rec_t")))
    rec["slot"] = slot
    # The zero bits of the status beat are not stored, so a record carries them as zero
    rec["stat"]["zero"] = 0
    return rec


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.valid = {}
        self.errors = []
        self.cycle = 0
        self.stats = dict(valid=0, retry_conflict=0, retry_empty=0)

    async def reset(self):
        dut = self.dut
        for name in ("llr_rob_valid", "llr_rob_rec", "egress_rob_rd_en", "egress_rob_rd_slot",
                     "egress_rob_free", "egress_rob_free_slot"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def step(self, write=None, read=None, free=None):
        """One cycle with an optional write record, read slot and freed slot."""
        dut = self.dut
        dut.llr_rob_valid.value = int(write is not None)
        if write is not None:
            dut.llr_rob_rec.value = hp.pack("rob_rec_t", write)
        dut.egress_rob_rd_en.value = int(read is not None)
        if read is not None:
            dut.egress_rob_rd_slot.value = read
        dut.egress_rob_free.value = int(free is not None)
        if free is not None:
            dut.egress_rob_free_slot.value = free
        # Expected answer, by the rules of the write port and bank
        expect = None
        if read is not None:
            conflict = write is not None and (write["slot"] & 1) == (read & 1)
            if conflict:
                expect = ("retry", "conflict")
            elif read not in self.valid:
                expect = ("retry", "empty")
            else:
                expect = ("valid", self.valid[read])
        if write is not None:
            self.valid[write["slot"]] = write
        if free is not None:
            self.valid.pop(free, None)
        await RisingEdge(dut.clk)
        dut.llr_rob_valid.value = 0
        dut.egress_rob_rd_en.value = 0
        dut.egress_rob_free.value = 0
        await ReadOnly()
        valid = int(dut.rob_egress_rd_valid.value)
        retry = int(dut.rob_egress_rd_retry.value)
        if expect is None:
            if valid or retry:
                self.errors.append(f"answer without a read at cycle {self.cycle}")
        elif expect[0] == "retry":
            if not retry or valid:
                self.errors.append(f"read of slot {read} not retried ({expect[1]})")
            self.stats["retry_" + expect[1]] += 1
        else:
            if not valid or retry:
                self.errors.append(f"read of slot {read} not answered")
            elif hp.unpack("rob_rec_t", dut.rob_egress_rd_data.value) != expect[1]:
                self.errors.append(f"read of slot {read} returned other data")
            self.stats["valid"] += 1
        self.cycle += 1
        await FallingEdge(dut.clk)


@cocotb.test()
async def random_access(dut):
    """Random writes, reads and frees against the port rules."""
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    bench = Bench(dut, 41)
    await bench.reset()
    before = int(dut.u_hsd_rob_chk.failures.value)
    rng = bench.rng
    empty = list(range(ROB_SLOTS))
    for _ in range(6000):
        write = None
        if empty and rng.random() < 0.5:
            slot = empty.pop(rng.randrange(len(empty)))
            write = random_record(rng, slot)
        read = rng.randrange(ROB_SLOTS) if rng.random() < 0.7 else None
        if read is not None and rng.random() < 0.6 and bench.valid:
            read = rng.choice(list(bench.valid))
        free = None
        candidates = [s for s in bench.valid if write is None or s != write["slot"]]
        if candidates and rng.random() < 0.4:
            free = rng.choice(candidates)
            empty.append(free)
        await bench.step(write, read, free)
    dut._log.info(f"answers {bench.stats}")
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert min(bench.stats.values()) > 100
    failures = int(dut.u_hsd_rob_chk.failures.value) - before
    assert failures == 0, f"{failures} assertion failures"
