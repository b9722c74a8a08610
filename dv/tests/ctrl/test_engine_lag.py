"""Held delay of each branch in the register file (sdf_ctrl_regs)"""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import layout as L
from ctrl_bench import H, Bench, branch_reg

NB = 4
VALID = H.SDF_ENG_BR_LAG_VALID_MASK
EIGHTHS = H.SDF_ENG_BR_LAG_EIGHTHS_MASK


def lag_reg(branch):
    return H.SDF_ENG_BRANCH_BASE(branch) + H.SDF_ENG_BR_LAG


def held_field(dut, branch):
    """Held delay of a branch as eng_cfg carries it, in the register's bit positions."""
    value = L.ENG_CFG.get(int(dut.eng_cfg.value), f"held_lag[{branch}]")
    return ((value >> 12) << 16) | (value & EIGHTHS)


def set_align(bench, branch, eighths, held=0):
    align = L.ALIGN_RESULT.put(L.ALIGN_RESULT.put(0, "delay_eighths", eighths), "held", held)
    bench.set_engine("readback", "align", align, branch)


async def record(bench, branch, ok=True):
    """One outcome record of a slot of the branch, successful or not."""
    await FallingEdge(bench.dut.clk)
    bench.set_engine("slot_ok", "ok", int(ok), branch)
    bench.set_engine("eng_branch_evt", "outcome", 1, branch)
    await FallingEdge(bench.dut.clk)
    bench.set_engine("slot_ok", "ok", 0, branch)
    bench.set_engine("eng_branch_evt", "outcome", 0, branch)
    await ClockCycles(bench.dut.clk, 2)


async def expect(bench, branch, want, label):
    seen = await bench.read(lag_reg(branch))
    carried = held_field(bench.dut, branch)
    bench.dut._log.info(f"branch {branch}, {label}: ENG_BR_LAG {seen:#07x}, eng_cfg {carried:#07x}")
    assert seen == want, f"branch {branch}, {label}: read {seen:#x}, expected {want:#x}"
    assert carried == want, f"branch {branch}, {label}: eng_cfg carries {carried:#x}, expected {want:#x}"


@cocotb.test()
async def write_and_learn(dut):
    """Writes with strobes, readback, and the delay set by a successful slot that took no held delay."""
    bench = Bench(dut)
    await bench.start()
    for branch in range(NB):
        await expect(bench, branch, 0, "after reset")

    # Write every branch and read back, the unused bits set
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (800 + 700 * branch) | 0xFFFE_F000)
    for branch in range(NB):
        await expect(bench, branch, VALID | (800 + 700 * branch), "written")
    await bench.write(lag_reg(3), 0x0000_0012, strb=0b0001)
    await expect(bench, 3, VALID | ((800 + 2100) & 0xF00) | 0x12, "byte 0 written alone")

    # Keep a valid delay through a successful slot
    set_align(bench, 0, 8 * 55 + 2)
    await record(bench, 0)
    await expect(bench, 0, VALID | 800, "slot recorded while valid")

    # A write blocks learning until the next outcome record of the branch
    await bench.write(lag_reg(1), 0)
    set_align(bench, 1, 261)
    await record(bench, 1)
    await expect(bench, 1, 0, "first slot after a write")
    await record(bench, 1)
    await expect(bench, 1, VALID | 261, "second slot after a write")

    # A slot that took a held delay, or one that failed, sets nothing
    await bench.write(lag_reg(2), 0)
    await record(bench, 2, ok=False)
    set_align(bench, 2, 300, held=1)
    await record(bench, 2)
    await expect(bench, 2, 0, "slot that took a held delay")
    set_align(bench, 2, 300)
    await record(bench, 2, ok=False)
    await expect(bench, 2, 0, "outcome without a successful slot")
    await record(bench, 2)
    await expect(bench, 2, VALID | 300, "successful slot")


@cocotb.test()
async def write_meets_record(dut):
    """A write in the clock of a successful slot record wins, and a write to ENG_LAG clears VALID everywhere."""
    bench = Bench(dut)
    await bench.start()
    set_align(bench, 2, 8 * 20)
    await record(bench, 2, ok=False)

    def record_in_clock_3(clock):
        if clock in (3, 4):
            bench.set_engine("slot_ok", "ok", int(clock == 3), 2)
            bench.set_engine("eng_branch_evt", "outcome", int(clock == 3), 2)

    result = await bench.apb.write(lag_reg(2), 45, on_clock=record_in_clock_3)
    assert not result.error
    await expect(bench, 2, 45, "write with VALID clear in the clock of a slot record")
    await record(bench, 2)
    await expect(bench, 2, 45, "next slot, which may have copied before the write")
    await record(bench, 2)
    await expect(bench, 2, VALID | 160, "slot after that")

    # Clear every VALID with a write to ENG_LAG
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (500 + branch))
    lag = H.SDF_ENG_BASE + H.SDF_ENG_LAG
    await bench.write(lag, await bench.read(lag))
    for branch in range(NB):
        await expect(bench, branch, 500 + branch, "after a write to ENG_LAG")
    set_align(bench, 0, 400)
    await record(bench, 0)
    await expect(bench, 0, 500, "first slot after the ENG_LAG write")


@cocotb.test()
async def soft_reset(dut):
    """Soft reset keeps the held delay, and a write during it is taken."""
    bench = Bench(dut)
    await bench.start()
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (40 + branch))
    await bench.write(branch_reg(1, H.SDF_BR_CTRL), H.SDF_BR_CTRL_SOFT_RESET_MASK)
    for branch in range(NB):
        await expect(bench, branch, VALID | (40 + branch), "branch 1 in soft reset")
    await bench.write(lag_reg(1), VALID | 77)
    await expect(bench, 1, VALID | 77, "written during soft reset")
    await bench.write(branch_reg(1, H.SDF_BR_CTRL), 0)
    await expect(bench, 1, VALID | 77, "soft reset released")


@cocotb.test()
async def zero_strobe_writes(dut):
    """Writes with pstrb at zero change nothing and block no learning, and reserved bytes follow the strobes."""
    bench = Bench(dut)
    await bench.start()
    lag = H.SDF_ENG_BASE + H.SDF_ENG_LAG
    failures = []

    async def check(branch, want, label):
        seen = await bench.read(lag_reg(branch))
        carried = held_field(bench.dut, branch)
        dut._log.info(f"branch {branch}, {label}: ENG_BR_LAG {seen:#07x}, eng_cfg {carried:#07x}, "
                      f"expected {want:#07x}")
        if seen != want or carried != want:
            failures.append(f"branch {branch}, {label}: read {seen:#x}, eng_cfg {carried:#x}, expected {want:#x}")

    # Keep every VALID through a write to ENG_LAG without strobes
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | 0x155)
    await bench.write(lag, 0x430, strb=0)
    assert await bench.read(lag) == 0x430
    for branch in range(NB):
        await check(branch, VALID | 0x155, "ENG_LAG written with pstrb 0")

    # Learn after a write without strobes between two outcome records
    for branch in (1, 2):
        await bench.write(lag_reg(branch), 0)
        await record(bench, branch, ok=False)
    await bench.write(lag_reg(1), VALID | 999, strb=0)
    await check(1, 0, "ENG_BR_LAG written with pstrb 0")
    set_align(bench, 1, 261)
    await record(bench, 1)
    await check(1, VALID | 261, "successful slot after an ENG_BR_LAG write with pstrb 0")
    await bench.write(lag, 0x521, strb=0)
    assert await bench.read(lag) == 0x430
    set_align(bench, 2, 300)
    await record(bench, 2)
    await check(2, VALID | 300, "successful slot after an ENG_LAG write with pstrb 0")

    # Write reserved bytes alone, which clears every VALID through ENG_LAG only
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (0x200 + branch))
    await bench.write(lag_reg(3), 0xFF00_0000, strb=0b1000)
    await check(3, VALID | 0x203, "ENG_BR_LAG written on byte 3 alone")
    await bench.write(lag, 0xFFFF_0000, strb=0b1100)
    assert await bench.read(lag) == 0x430
    for branch in range(NB):
        await check(branch, 0x200 + branch, "ENG_LAG written on bytes 2 and 3 alone")

    assert not failures, "; ".join(failures)


def test_engine_lag():
    from common.sim import run
    run("sdf_ctrl_regs", "test_engine_lag", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/ctrl.f"), build_name="ctrl-engine",
        testcase=["write_and_learn", "write_meets_record", "soft_reset"])


def test_engine_lag_zero_strobes():
    from common.sim import run
    run("sdf_ctrl_regs", "test_engine_lag", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/ctrl.f"), build_name="ctrl-engine", testcase="zero_strobe_writes")
