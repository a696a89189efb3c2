import cocotb

from hsd_env import bounded
from hsd_measure import REDUCED, check_budgeted_ber, check_exactness, check_latency, check_throughput


@cocotb.test()
async def test_reduced_throughput(dut):
    """Sustained cycles per RE at reduced size."""
    await bounded(dut, check_throughput(dut, REDUCED["throughput_prb"]), 400_000)


@cocotb.test()
async def test_reduced_latency(dut):
    """Latency of every RE of the reduced throughput runs."""
    await bounded(dut, check_latency(dut, REDUCED["throughput_prb"]), 400_000)


@cocotb.test()
async def test_reduced_exactness(dut):
    """Exactness against exhaustive ML and floating-point max-log at reduced size."""
    await bounded(dut, check_exactness(dut, REDUCED["exact_prb"]), 200_000)


@cocotb.test()
async def test_reduced_budgeted_ber(dut):
    """Budgeted BER against unlimited search at reduced size."""
    await bounded(dut, check_budgeted_ber(dut, REDUCED["ber_prb"]), 200_000)
