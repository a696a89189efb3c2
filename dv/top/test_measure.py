import cocotb

from hsd_env import bounded, env_int
from hsd_measure import (FULL, REDUCED, check_budgeted_ber, check_exactness, check_latency, check_one_allocation,
                         check_soft_ber, check_soft_exactness, check_soft_latency, check_soft_throughput,
                         check_throughput)


def size(name, key):
    return env_int(name, REDUCED[key], FULL[key])


@cocotb.test()
async def test_throughput(dut):
    """Sustained cycles per RE between the first input beats of the second and fourth of four copies."""
    await bounded(dut, check_throughput(dut, size("HSD_MEASURE_PRB", "throughput_prb")), 2_000_000)


@cocotb.test()
async def test_throughput_one_allocation(dut):
    """Cycles per RE from the first input beat to the last LLR beat of one allocation with nothing before or behind
    it."""
    await bounded(dut, check_one_allocation(dut, size("HSD_MEASURE_PRB", "throughput_prb")), 1_000_000)


@cocotb.test()
async def test_latency(dut):
    """Every RE of the throughput runs leaves within 4 x cap + 200 cycles of its received vector."""
    await bounded(dut, check_latency(dut, size("HSD_MEASURE_PRB", "throughput_prb")), 2_000_000)


@cocotb.test()
async def test_exactness(dut):
    """Unlimited search with radius 0 against exhaustive ML and floating-point max-log."""
    await bounded(dut, check_exactness(dut, size("HSD_MEASURE_EXACT_PRB", "exact_prb")), 1_000_000)


@cocotb.test()
async def test_budgeted_ber(dut):
    """Raw BER at 4 layers, 64-QAM, 20 dB and budget 64 against unlimited search, at group size 4."""
    await bounded(dut, check_budgeted_ber(dut, size("HSD_MEASURE_BER_PRB", "ber_prb")), 1_000_000)


@cocotb.test()
async def test_budgeted_ber_group6(dut):
    """The budgeted BER at group size 6."""
    await bounded(dut, check_budgeted_ber(dut, size("HSD_MEASURE_BER_PRB", "ber_prb"), group=6), 1_000_000)


@cocotb.test()
async def test_budgeted_ber_group12(dut):
    """The budgeted BER at group size 12."""
    await bounded(dut, check_budgeted_ber(dut, size("HSD_MEASURE_BER_PRB", "ber_prb"), group=12), 1_000_000)


@cocotb.test()
async def test_soft_throughput(dut):
    """The throughput runs with soft input, a priori LLRs at mutual information 0.5."""
    await bounded(dut, check_soft_throughput(dut, size("HSD_MEASURE_PRB", "throughput_prb")), 2_000_000)


@cocotb.test()
async def test_soft_latency(dut):
    """Every RE of the soft throughput runs leaves within 4 x cap + 200 cycles of the later of its own last beats on
    the two streams and the last a priori beat of every RE ahead of it."""
    await bounded(dut, check_soft_latency(dut, size("HSD_MEASURE_PRB", "throughput_prb")), 2_000_000)


@cocotb.test()
async def test_soft_exactness(dut):
    """Unlimited search with radius 0 and soft input against the exhaustive a posteriori point and max-log."""
    await bounded(dut, check_soft_exactness(dut, size("HSD_MEASURE_EXACT_PRB", "exact_prb")), 1_000_000)


@cocotb.test()
async def test_soft_ber(dut):
    """A posteriori BER at 4 layers, 64-QAM, 20 dB and budget 64 with soft input against unlimited search, at group
    size 4."""
    await bounded(dut, check_soft_ber(dut, size("HSD_MEASURE_BER_PRB", "ber_prb")), 1_000_000)


@cocotb.test()
async def test_soft_ber_group6(dut):
    """The soft budgeted a posteriori BER at group size 6."""
    await bounded(dut, check_soft_ber(dut, size("HSD_MEASURE_BER_PRB", "ber_prb"), group=6), 1_000_000)


@cocotb.test()
async def test_soft_ber_group12(dut):
    """The soft budgeted a posteriori BER at group size 12."""
    await bounded(dut, check_soft_ber(dut, size("HSD_MEASURE_BER_PRB", "ber_prb"), group=12), 1_000_000)
