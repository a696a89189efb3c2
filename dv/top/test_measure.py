import cocotb

from hsd_env import bounded, env_int
from hsd_measure import FULL, REDUCED, check_budgeted_ber, check_exactness, check_latency, check_throughput


def size(name, key):
    return env_int(name, REDUCED[key], FULL[key])


@cocotb.test()
async def test_throughput(dut):
    """Sustained cycles per RE between the first input beats of the second and fourth of four copies."""
    await bounded(dut, check_throughput(dut, size("HSD_MEASURE_PRB", "throughput_prb")), 2_000_000)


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
    """Raw BER at 4 layers, 64-QAM, 20 dB and budget 64 against unlimited search."""
    await bounded(dut, check_budgeted_ber(dut, size("HSD_MEASURE_BER_PRB", "ber_prb")), 1_000_000)
