"""Held integer lag of each branch in the register file (sdf_ctrl_regs)"""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import layout as L
from ctrl_bench import H, Bench, branch_reg

NB = 4
VALID = H.SDF_ENG_BR_LAG_VALID_MASK
LAG_MASK = H.SDF_ENG_BR_LAG_LAG_MASK


def lag_reg(branch):
    return H.SDF_ENG_BRANCH_BASE(branch) + H.SDF_ENG_BR_LAG


def held_field(dut, branch):
    """Held lag of a branch as eng_cfg carries it, in the register's bit positions."""
    value = L.ENG_CFG.get(int(dut.eng_cfg.value), f"held_lag[{branch}]")
    return ((value >> 9) << 16) | (value & LAG_MASK)


def set_delay(bench, branch, eighths):
    bench.set_engine("readback", "align", L.ALIGN_RESULT.put(0, "delay_eighths", eighths), branch)


async def slot_ok(bench, branch, clocks=1):
    await FallingEdge(bench.dut.clk)
    bench.set_engine("eng_branch_evt", "slot_ok", 1, branch)
    bench.set_engine("eng_branch_evt", "outcome", 1, branch)
    await ClockCycles(bench.dut.clk, clocks, rising=False)
    bench.set_engine("eng_branch_evt", "slot_ok", 0, branch)
    bench.set_engine("eng_branch_evt", "outcome", 0, branch)
    await ClockCycles(bench.dut.clk, 2)


async def expect(bench, branch, want, label):
    seen = await bench.read(lag_reg(branch))
    carried = held_field(bench.dut, branch)
    bench.dut._log.info(f"branch {branch}, {label}: ENG_BR_LAG {seen:#07x}, eng_cfg {carried:#07x}")
    assert seen == want, f"branch {branch}, {label}: read {seen:#x}, expected {want:#x}"
    assert carried == want, f"branch {branch}, {label}: eng_cfg carries {carried:#x}, expected {want:#x}"


@cocotb.test()
async def write_and_slot(dut):
    """Writes, readback, the lag set by a successful slot while not valid, and a write that meets a slot record."""
    bench = Bench(dut)
    await bench.start()
    for branch in range(NB):
        await expect(bench, branch, 0, "after reset")

    # Write every branch and read back
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (100 + 70 * branch) | 0xFFFE_FE00)
    for branch in range(NB):
        await expect(bench, branch, VALID | (100 + 70 * branch), "written")

    # Keep a valid lag through a successful slot
    set_delay(bench, 0, 8 * 55 + 2)
    await slot_ok(bench, 0)
    await expect(bench, 0, VALID | 100, "slot recorded while valid")

    # Set the lag from the delay of a successful slot, rounding to D*
    for branch, eighths, lag in ((1, 8 * 33 - 4, 33), (2, 8 * 33 + 3, 33), (3, 8 * 61 - 1, 61)):
        await bench.write(lag_reg(branch), 0)
        set_delay(bench, branch, eighths)
        await slot_ok(bench, branch)
        await expect(bench, branch, VALID | lag, f"slot with delay {eighths} eighths")

    # An outcome without a successful slot, such as a build, sets nothing
    await bench.write(lag_reg(3), 0)
    await FallingEdge(dut.clk)
    bench.set_engine("eng_branch_evt", "outcome", 1, 3)
    await FallingEdge(dut.clk)
    bench.set_engine("eng_branch_evt", "outcome", 0, 3)
    await ClockCycles(dut.clk, 2)
    await expect(bench, 3, 0, "outcome without a successful slot")

    # A write in the clock of a successful slot record wins
    await bench.write(lag_reg(2), 0)
    set_delay(bench, 2, 8 * 20)

    def record_in_clock_3(clock):
        if clock in (3, 4):
            bench.set_engine("eng_branch_evt", "slot_ok", int(clock == 3), 2)

    result = await bench.apb.write(lag_reg(2), 45, on_clock=record_in_clock_3)
    assert not result.error
    await expect(bench, 2, 45, "write with VALID clear in the clock of a slot record")

    # The next record sets it, because the write left it not valid
    await slot_ok(bench, 2)
    await expect(bench, 2, VALID | 20, "next slot record")


@cocotb.test()
async def soft_reset(dut):
    """Soft reset clears the branch's held lag, loses writes while it is set, and leaves other branches."""
    bench = Bench(dut)
    await bench.start()
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (40 + branch))
    await bench.write(branch_reg(1, H.SDF_BR_CTRL), H.SDF_BR_CTRL_SOFT_RESET_MASK)
    await expect(bench, 1, 0, "soft reset set")
    for branch in (0, 2, 3):
        await expect(bench, branch, VALID | (40 + branch), "other branch in soft reset")

    # Lose a write and a slot record during soft reset
    result = await bench.apb.write(lag_reg(1), VALID | 77)
    assert not result.error, "write during soft reset refused"
    await expect(bench, 1, 0, "written during soft reset")
    set_delay(bench, 1, 8 * 30)
    await slot_ok(bench, 1)
    await expect(bench, 1, 0, "slot record during soft reset")

    # Release and write again
    await bench.write(branch_reg(1, H.SDF_BR_CTRL), 0)
    await expect(bench, 1, 0, "soft reset released")
    await bench.write(lag_reg(1), VALID | 78)
    await expect(bench, 1, VALID | 78, "written after the release")


def test_engine_lag():
    from common.sim import run
    run("sdf_ctrl_regs", "test_engine_lag", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/ctrl.f"), build_name="ctrl-engine")
