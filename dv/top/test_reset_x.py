import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from hsd_env import CLK_PS

# Low in reset and until the block has left it
HELD_LOW = ("s_axis_tready", "s_axis_apr_tready", "pready",
            "m_axis_llr_tvalid", "m_axis_stat_tvalid")
CONTROL = HELD_LOW + ("m_axis_llr_tlast", "m_axis_stat_tlast", "irq", "pslverr")

INPUTS_LOW = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
              "s_axis_tvalid", "s_axis_tdata", "s_axis_tuser", "s_axis_tlast",
              "s_axis_apr_tvalid", "s_axis_apr_tdata", "s_axis_apr_tuser",
              "s_axis_apr_tlast")
INPUTS_HIGH = ("m_axis_llr_tready", "m_axis_stat_tready")

RESET_CYCLES = 4
LEAVE_EDGES = 3
WATCH_CYCLES = 64


def unknown(dut, names):
    return [f"{name}={getattr(dut, name).value}" for name in names
            if not getattr(dut, name).value.is_resolvable]


def high(dut, names):
    return [name for name in names if int(getattr(dut, name).value) != 0]


@cocotb.test()
async def test_reset_from_x(dut):
    """Leaves reset from an unknown start with every control output known."""
    for name in INPUTS_LOW:
        getattr(dut, name).value = 0
    for name in INPUTS_HIGH:
        getattr(dut, name).value = 1
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())

    # IN RESET
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    missing = unknown(dut, HELD_LOW)
    assert not missing, f"unknown in reset: {missing}"
    assert not high(dut, HELD_LOW), f"high in reset: {high(dut, HELD_LOW)}"

    # LEAVING RESET
    dut.rst_n.value = 1
    for _ in range(LEAVE_EDGES - 1):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        missing = unknown(dut, HELD_LOW)
        assert not missing, f"unknown while leaving reset: {missing}"
        assert not high(dut, HELD_LOW), f"high while leaving reset: {high(dut, HELD_LOW)}"

    # OUT OF RESET
    for cycle in range(WATCH_CYCLES):
        await FallingEdge(dut.clk)
        missing = unknown(dut, CONTROL)
        assert not missing, f"unknown {cycle} cycles after reset: {missing}"
