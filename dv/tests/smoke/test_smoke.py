"""Reset and clock smoke test of the top level."""

from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer


@cocotb.test()
async def reset_quiet(dut):
    """Ports stay idle through reset."""
    dut.rst_n.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.s_axis_tvalid.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    await ClockCycles(dut.clk, 5)
    assert int(dut.s_axis_tready.value) == 0
    assert int(dut.pready.value) == 0
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 20)
    await RisingEdge(dut.clk)


def test_smoke():
    from common.sim import run
    run("sdf_top", "test_smoke", Path(__file__).parent, build_name="smoke")
