import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import hsd_pack as hp

ROB_SLOTS = 512
APR_W = hp.width("llr_bytes_t")


class Bench:
    """Reservations write slots in order, at most one per cycle, and reads come from the LLR unit, which
    repeats a retried read in the next cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.entries = {}
        self.next_slot = 0
        self.errors = []
        self.stats = dict(valid=0, retry=0, again=0)

    async def reset(self):
        dut = self.dut
        for name in ("dispatch_apr_wr_en", "dispatch_apr_wr_slot", "dispatch_apr_wr_bytes", "llr_apr_rd_en",
                     "llr_apr_rd_slot"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def run(self, cycles, write_prob, read_prob):
        dut = self.dut
        retry_slot = None
        for _ in range(cycles):
            write = None
            if self.rng.random() < write_prob:
                write = (self.next_slot, self.rng.getrandbits(APR_W))
                self.next_slot = (self.next_slot + 1) % ROB_SLOTS
            if retry_slot is not None:
                read = retry_slot
                self.stats["again"] += 1
            elif self.entries and self.rng.random() < read_prob:
                read = self.rng.choice(list(self.entries))
            else:
                read = None
            dut.dispatch_apr_wr_en.value = int(write is not None)
            if write is not None:
                dut.dispatch_apr_wr_slot.value = write[0]
                dut.dispatch_apr_wr_bytes.value = write[1]
            dut.llr_apr_rd_en.value = int(read is not None)
            if read is not None:
                dut.llr_apr_rd_slot.value = read
            # The write goes ahead of a read on its bank
            clash = write is not None and read is not None and (write[0] & 1) == (read & 1)
            if read is not None and not clash:
                # A write of the same slot in this cycle is not yet seen by the read
                expect = self.entries.get(read)
            if write is not None:
                self.entries[write[0]] = write[1]
            await RisingEdge(dut.clk)
            dut.dispatch_apr_wr_en.value = 0
            dut.llr_apr_rd_en.value = 0
            await ReadOnly()
            valid = int(dut.apr_llr_rd_valid.value)
            retry = int(dut.apr_llr_rd_retry.value)
            retry_slot = None
            if read is None:
                if valid or retry:
                    self.errors.append("answer without a read")
            elif clash:
                if not retry or valid:
                    self.errors.append(f"read of slot {read} beside a write on its bank not retried")
                self.stats["retry"] += 1
                retry_slot = read
            else:
                if not valid or retry:
                    self.errors.append(f"read of slot {read} not answered")
                elif int(dut.apr_llr_rd_bytes.value) != expect:
                    self.errors.append(f"read of slot {read} returned other bytes")
                self.stats["valid"] += 1
            await FallingEdge(dut.clk)


@cocotb.test()
async def reservations_and_reads(dut):
    """Writes in slot order beside random reads: a clash retries once, and the repeated read is served."""
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    bench = Bench(dut, 5)
    await bench.reset()
    before = int(dut.u_hsd_rob_apr_chk.failures.value)
    # Writes in every cycle, then sparse writes, across the wrap of the slots
    await bench.run(1200, 1.0, 0.5)
    await bench.run(3000, 0.3, 0.7)
    dut._log.info(f"answers {bench.stats}")
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert min(bench.stats.values()) > 100
    failures = int(dut.u_hsd_rob_apr_chk.failures.value) - before
    assert failures == 0, f"{failures} assertion failures"
