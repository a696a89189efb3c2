import cocotb

from hsd_env import bounded
from hsd_measure import (REDUCED, check_budgeted_ber, check_exactness, check_latency, check_soft_ber,
                         check_soft_exactness, check_soft_latency, check_soft_throughput, check_throughput)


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


@cocotb.test()
async def test_reduced_soft_throughput(dut):
    """Sustained cycles per RE with soft input at reduced size."""
    await bounded(dut, check_soft_throughput(dut, REDUCED["throughput_prb"]), 400_000)


@cocotb.test()
async def test_reduced_soft_latency(dut):
    """Latency of every RE of the reduced soft throughput runs."""
    await bounded(dut, check_soft_latency(dut, REDUCED["throughput_prb"]), 400_000)


@cocotb.test()
async def test_reduced_soft_exactness(dut):
    """Exactness with soft input against the exhaustive a posteriori point and max-log at reduced size."""
    await bounded(dut, check_soft_exactness(dut, REDUCED["exact_prb"]), 200_000)


@cocotb.test()
async def test_reduced_soft_ber(dut):
    """Budgeted a posteriori BER with soft input against unlimited search at reduced size."""
    await bounded(dut, check_soft_ber(dut, REDUCED["ber_prb"]), 200_000)
