"""Actuator tests: bit-true output with random LUTs and lags, bypass and rollback to bypass."""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dpd_harness import PathHarness, pack_lags, random_table
from model.dpd import ACTUATOR_LATENCY


@cocotb.test()
async def random_luts_and_lags(dut):
    """Random LUT contents in both banks, random lags changed in mid-stream."""
    h = PathHarness(dut, seed=11)
    await h.start()
    h.random_x()
    dut.term_cfg.value = pack_lags([(h.rng.randint(0, 3), h.rng.randint(0, 3)) for _ in range(12)])
    tables = [random_table(h.rng, scale=0.25, unity=True), random_table(h.rng, scale=1.0)]

    dut._log.info("loading the first table into the shadow bank")
    await h.load_shadow(tables[0])
    await h.command("swap")
    await h.wait_idle()
    dut._log.info("loading the second table")
    await h.load_shadow(tables[1])

    for segment in range(8):
        lags = [(h.rng.randint(0, 3), h.rng.randint(0, 3)) for _ in range(12)]
        dut._log.info(f"segment {segment}: lags {lags}")
        await FallingEdge(dut.clk)
        dut.term_cfg.value = pack_lags(lags)
        level = [32767, 12000, 3000, 32767][segment % 4]
        h.random_x(level)
        await ClockCycles(dut.clk, 120)
        if segment % 2:
            await h.command("swap")
    await h.settle()
    h.finish("random_luts_and_lags")


@cocotb.test()
async def rollback_to_bypass(dut):
    """A rollback after the first swap out of bypass returns the output exactly to the input."""
    h = PathHarness(dut, seed=12)
    await h.start()
    h.random_x()
    dut.term_cfg.value = pack_lags([(h.rng.randint(0, 3), h.rng.randint(0, 3)) for _ in range(12)])
    await h.load_shadow(random_table(h.rng, scale=0.5, unity=True))
    await h.command("swap")
    await h.wait_idle(100)
    assert int(dut.bypass.value) == 0 and int(dut.rollback_bypass.value) == 1
    dut._log.info("rolling back to bypass")
    await h.command("rollback")
    await h.wait_idle(60)
    assert int(dut.bypass.value) == 1
    first = h.edge
    await ClockCycles(dut.clk, 200)
    # Check u against x directly, beside the model comparison
    for edge in range(first + 30, h.edge - 1):
        assert h.actuator.output(edge)[0] == h.actuator.pairs[edge - (ACTUATOR_LATENCY - 1)], "bypass output differs from x"
    await h.settle()
    h.finish("rollback_to_bypass")


@cocotb.test()
async def restart_on_table(dut):
    """Reset and clear of the actuator alone while a table is active, so the first samples use the LUTs."""
    h = PathHarness(dut, seed=13)
    await h.start()
    h.random_x()
    lags = [(3, 3), (3, 0), (0, 3), (2, 1)] + [(h.rng.randint(0, 3), h.rng.randint(0, 3)) for _ in range(8)]
    dut.term_cfg.value = pack_lags(lags)
    await h.load_shadow(random_table(h.rng, scale=0.2, unity=True))
    await h.command("swap")
    await h.wait_idle(30)
    for index in range(24):
        await ClockCycles(dut.clk, h.rng.randint(25, 60))
        await FallingEdge(dut.clk)
        signal = "rst_n" if index % 2 == 0 else "clear"
        dut._log.info(f"{signal} for {1 + index % 3} clocks")
        dut.bank_hold.value = 1
        getattr(dut, signal).value = 0 if signal == "rst_n" else 1
        for _ in range(1 + index % 3):
            await FallingEdge(dut.clk)
        getattr(dut, signal).value = 1 if signal == "rst_n" else 0
        dut.bank_hold.value = 0
    await h.settle()
    assert int(dut.bypass.value) == 0
    h.finish("restart_on_table")


def test_dpd_actuator():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_dpd_path_tb", "test_dpd_actuator", here, filelists=("rtl/common.f", "rtl/dpd.f"),
        extra_sources=[here / "sdf_dpd_path_tb.sv"], build_name="dpd-actuator")
