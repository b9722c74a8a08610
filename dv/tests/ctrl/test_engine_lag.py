"""Held delay of each branch in the register file (sdf_ctrl_regs)"""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import layout as L
from ctrl_bench import H, Bench, branch_reg

NB = 4
VALID = H.SDF_ENG_BR_LAG_VALID_MASK
PROBE = H.SDF_ENG_BR_LAG_PROBE_MASK
PROBED = H.SDF_ENG_BR_LAG_PROBED_MASK
EIGHTHS = H.SDF_ENG_BR_LAG_EIGHTHS_MASK
ENG_LAG = H.SDF_ENG_BASE + H.SDF_ENG_LAG

OK, DIVERGING, ALIGN_WEAK, TRIPPED = 0, 2, 3, 11

# Last lag at the reset ENG_LAG, lags 48 to 111
LAG_LAST = 111


def lag_reg(branch):
    return H.SDF_ENG_BRANCH_BASE(branch) + H.SDF_ENG_BR_LAG


def phase_7(lag):
    return 8 * lag + 3


def held_field(dut, branch):
    """Held delay of a branch as eng_cfg carries it, in the register's bit positions."""
    eng_cfg = int(dut.eng_cfg.value)
    value = L.ENG_CFG.get(eng_cfg, f"held_lag[{branch}]")
    return (L.HELD_LAG.get(value, "eighths") | L.HELD_LAG.get(value, "valid") << 16
            | L.ENG_CFG.get(eng_cfg, f"held_probe[{branch}]") << 17)


def set_align(bench, branch, eighths, held=0):
    align = L.ALIGN_RESULT.put(L.ALIGN_RESULT.put(0, "delay_eighths", eighths), "held", held)
    bench.set_engine("readback", "align", align, branch)


def drive_copy(bench, branch, on):
    bench.set_engine("slot_copy", "copy", int(on), branch)


def drive_record(bench, branch, on, code=OK, probe=0):
    """Record inputs of one slot end: outcome strobe, slot_ok and slot_end."""
    bench.set_engine("readback", "outcome", code if on else 0, branch)
    bench.set_engine("slot_ok", "ok", int(on and code == OK), branch)
    bench.set_engine("slot_end", "probe", int(on) & probe, branch)
    bench.set_engine("slot_end", "solver_diverging", int(on and code == DIVERGING), branch)
    bench.set_engine("eng_branch_evt", "outcome", int(on), branch)


async def copy(bench, branch):
    """Clock W of a slot of the branch, returning the PROBE bit that the slot takes."""
    await FallingEdge(bench.dut.clk)
    drive_copy(bench, branch, True)
    took = held_field(bench.dut, branch) >> 17 & 1
    await FallingEdge(bench.dut.clk)
    drive_copy(bench, branch, False)
    return took


async def record(bench, branch, code=OK, probe=0):
    """One outcome record of a slot of the branch."""
    await FallingEdge(bench.dut.clk)
    drive_record(bench, branch, True, code, probe)
    await FallingEdge(bench.dut.clk)
    drive_record(bench, branch, False)
    await ClockCycles(bench.dut.clk, 2)


async def slot(bench, branch, eighths, code=OK, held=0):
    """Adaptation slot of the branch from clock W to its record, with a solver outcome."""
    set_align(bench, branch, eighths, held)
    took = await copy(bench, branch)
    await ClockCycles(bench.dut.clk, 3)
    await record(bench, branch, code, took)
    return took


async def write_in_clock_3(bench, addr, data, action, strb=0xF):
    """Write with action driven in access clock 3, where the write takes effect."""
    def drive(clock):
        if clock in (3, 4):
            action(clock == 3)
    result = await bench.apb.write(addr, data, strb, on_clock=drive)
    action(False)
    assert not result.error, f"write {addr:#07x} failed"


async def expect(bench, branch, want, label):
    seen = await bench.read(lag_reg(branch))
    carried = held_field(bench.dut, branch)
    bench.dut._log.info(f"branch {branch}, {label}: ENG_BR_LAG {seen:#07x}, eng_cfg {carried:#07x}")
    assert seen == want, f"branch {branch}, {label}: read {seen:#x}, expected {want:#x}"
    assert carried == want & ~PROBED, f"branch {branch}, {label}: eng_cfg carries {carried:#x}, expected {want:#x}"


async def start_probe(bench, branch, lag):
    await slot(bench, branch, phase_7(lag), DIVERGING)
    await expect(bench, branch, VALID | PROBE | (phase_7(lag) + 1), "slot refused by the solver on phase 7")


@cocotb.test()
async def write_and_learn(dut):
    """Writes with strobes, readback, and the delay set by a successful slot that took no held delay."""
    bench = Bench(dut)
    await bench.start()
    for branch in range(NB):
        await expect(bench, branch, 0, "after reset")

    # Write every branch and read back, the read-only and unused bits set
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (800 + 700 * branch) | 0xFFFE_F000)
    for branch in range(NB):
        await expect(bench, branch, VALID | (800 + 700 * branch), "written")
    await bench.write(lag_reg(3), 0x0000_0012, strb=0b0001)
    await expect(bench, 3, VALID | ((800 + 2100) & 0xF00) | 0x12, "byte 0 written alone")

    # Keep a valid delay through a successful slot
    await slot(bench, 0, 8 * 55 + 2)
    await expect(bench, 0, VALID | 800, "slot recorded while valid")

    # Learn in a slot that copies after a write
    await bench.write(lag_reg(1), 0)
    await slot(bench, 1, 261)
    await expect(bench, 1, VALID | 261, "slot that copied after a write")

    # A slot that took a held delay, or one that failed, sets nothing
    await bench.write(lag_reg(2), 0)
    await slot(bench, 2, 300, held=1)
    await expect(bench, 2, 0, "slot that took a held delay")
    await slot(bench, 2, 300, ALIGN_WEAK)
    await expect(bench, 2, 0, "slot refused by alignment")
    await slot(bench, 2, 300)
    await expect(bench, 2, VALID | 300, "successful slot")


@cocotb.test()
async def write_meets_record(dut):
    """A write in the clock of a record or from clock W of the slot wins, and a write to ENG_LAG clears VALID."""
    bench = Bench(dut)
    await bench.start()

    # Write in the record clock
    set_align(bench, 2, 8 * 20)
    await copy(bench, 2)
    await write_in_clock_3(bench, lag_reg(2), 45, lambda on: drive_record(bench, 2, on))
    await expect(bench, 2, 45, "write with VALID clear in the clock of a successful record")

    # Write after clock W of the slot
    await copy(bench, 2)
    await bench.write(lag_reg(2), 46)
    await record(bench, 2)
    await expect(bench, 2, 46, "write between clock W and the record")

    # Write in clock W itself
    await write_in_clock_3(bench, lag_reg(2), 47, lambda on: drive_copy(bench, 2, on))
    await record(bench, 2)
    await expect(bench, 2, 47, "write in clock W")
    await slot(bench, 2, 8 * 20)
    await expect(bench, 2, VALID | 160, "next slot")

    # Clear every VALID with a write to ENG_LAG, which blocks a slot that copied before it
    for branch in range(NB):
        await bench.write(lag_reg(branch), VALID | (500 + branch))
    set_align(bench, 0, 400)
    await copy(bench, 0)
    await bench.write(ENG_LAG, await bench.read(ENG_LAG))
    for branch in range(NB):
        await expect(bench, branch, 500 + branch, "after a write to ENG_LAG")
    await record(bench, 0)
    await expect(bench, 0, 500, "slot that copied before the ENG_LAG write")
    await slot(bench, 0, 400)
    await expect(bench, 0, VALID | 400, "slot that copied after it")


@cocotb.test()
async def soft_reset(dut):
    """Soft reset keeps the held delay and a probe, and a write during it is taken."""
    bench = Bench(dut)
    await bench.start()
    for branch in (0, 1, 3):
        await bench.write(lag_reg(branch), VALID | (40 + branch))
    await start_probe(bench, 2, 60)
    await bench.write(branch_reg(1, H.SDF_BR_CTRL), H.SDF_BR_CTRL_SOFT_RESET_MASK)
    await bench.write(branch_reg(2, H.SDF_BR_CTRL), H.SDF_BR_CTRL_SOFT_RESET_MASK)
    for branch in (0, 1, 3):
        await expect(bench, branch, VALID | (40 + branch), "branches 1 and 2 in soft reset")
    await expect(bench, 2, VALID | PROBE | (phase_7(60) + 1), "probe in soft reset")
    await bench.write(lag_reg(1), VALID | 77)
    await expect(bench, 1, VALID | 77, "written during soft reset")
    await bench.write(branch_reg(1, H.SDF_BR_CTRL), 0)
    await bench.write(branch_reg(2, H.SDF_BR_CTRL), 0)
    await expect(bench, 1, VALID | 77, "soft reset released")
    await expect(bench, 2, VALID | PROBE | (phase_7(60) + 1), "probe after soft reset")


@cocotb.test()
async def probe_start_and_end(dut):
    """A solver refusal on phase 7 starts a probe, whose slot sets PROBED on success and clears VALID otherwise."""
    bench = Bench(dut)
    await bench.start()

    # Succeed, keep the probed delay through later slots and clear PROBED with a write
    await start_probe(bench, 0, 70)
    assert await slot(bench, 0, 8 * 71 + 1, held=1), "the probe slot did not take PROBE"
    await expect(bench, 0, VALID | PROBED | (8 * 71 + 1), "probe slot accepted")
    await slot(bench, 0, 8 * 71, held=1)
    await slot(bench, 0, phase_7(70), DIVERGING, held=1)
    await expect(bench, 0, VALID | PROBED | (8 * 71 + 1), "later slots with the probed delay")
    await bench.write(lag_reg(0), VALID | 300, strb=0b0011)
    await expect(bench, 0, VALID | 300, "EIGHTHS written after the probe")

    # Fail the probe slot on the solver, on alignment and by a trip before the record
    for code in (DIVERGING, ALIGN_WEAK, TRIPPED):
        await start_probe(bench, 1, 70)
        assert await slot(bench, 1, 8 * 71, code, held=1), "the probe slot did not take PROBE"
        await expect(bench, 1, phase_7(70) + 1, f"probe slot ended with outcome {code}")

    # Keep the probe through the record of a slot that stopped before clock W
    await start_probe(bench, 2, 70)
    set_align(bench, 2, 0)
    await record(bench, 2, TRIPPED)
    await expect(bench, 2, VALID | PROBE | (phase_7(70) + 1), "record of a slot that stopped before clock W")

    # Start no probe off phase 7, from the builder, with a valid delay, or next to the last lag
    await slot(bench, 3, 8 * 70 + 2, DIVERGING)
    await expect(bench, 3, 0, "solver refusal on phase 6")
    set_align(bench, 3, phase_7(70))
    await copy(bench, 3)
    await FallingEdge(dut.clk)
    drive_record(bench, 3, True, DIVERGING)
    bench.set_engine("slot_end", "solver_diverging", 0, 3)
    await FallingEdge(dut.clk)
    drive_record(bench, 3, False)
    await expect(bench, 3, 0, "builder refusal on phase 7")
    await slot(bench, 3, phase_7(LAG_LAST - 1), DIVERGING)
    await expect(bench, 3, 0, "solver refusal on phase 7 of D_last - 1")
    await start_probe(bench, 3, LAG_LAST - 2)
    await bench.write(lag_reg(3), VALID | 200)
    await slot(bench, 3, phase_7(70), DIVERGING, held=1)
    await expect(bench, 3, VALID | 200, "solver refusal on phase 7 with a held delay")

    # Take D_last from a written ENG_LAG, lags 8 to 23
    await bench.write(ENG_LAG, 8 | 1 << 8)
    await slot(bench, 1, phase_7(22), DIVERGING)
    await expect(bench, 1, phase_7(70) + 1, "solver refusal on phase 7 of lag 22, D_last 23")
    await slot(bench, 1, phase_7(21), DIVERGING)
    await expect(bench, 1, VALID | PROBE | (phase_7(21) + 1), "solver refusal on phase 7 of lag 21, D_last 23")


@cocotb.test()
async def probe_writes(dut):
    """Writes during a probe: no strobe changes nothing, a strobe clears PROBE, and VALID follows byte 2."""
    bench = Bench(dut)
    await bench.start()
    probe_delay = phase_7(70) + 1

    # Write with no strobe, which neither changes nor blocks
    await start_probe(bench, 0, 70)
    await bench.write(lag_reg(0), 0x7_0123, strb=0)
    await bench.write(ENG_LAG, 0x0510, strb=0)
    await expect(bench, 0, VALID | PROBE | probe_delay, "writes with no strobe")
    set_align(bench, 0, 8 * 71, held=1)
    took = await copy(bench, 0)
    await bench.write(lag_reg(0), 0, strb=0)
    await record(bench, 0, OK, took)
    await expect(bench, 0, VALID | PROBED | (8 * 71), "probe slot with a strobeless write after clock W")
    assert await bench.read(ENG_LAG) == 0x430, "a strobeless write changed ENG_LAG"

    # Write the reserved byte or EIGHTHS alone, which clears VALID with PROBE
    await start_probe(bench, 1, 70)
    await bench.write(lag_reg(1), 0xFF00_0000, strb=0b1000)
    await expect(bench, 1, probe_delay, "reserved byte written during a probe")
    await start_probe(bench, 1, 70)
    await bench.write(lag_reg(1), VALID | 0x345, strb=0b0011)
    await expect(bench, 1, 0x345, "EIGHTHS written during a probe")

    # Write VALID alone, which keeps the probe delay as a held delay
    await start_probe(bench, 2, 70)
    await bench.write(lag_reg(2), VALID, strb=0b0100)
    await expect(bench, 2, VALID | probe_delay, "VALID written during a probe")

    # Write in the record clock of a probe slot, and in that of a refusal that would start one
    await start_probe(bench, 3, 70)
    set_align(bench, 3, 8 * 71, held=1)
    took = await copy(bench, 3)
    await write_in_clock_3(bench, lag_reg(3), VALID | 0x222, lambda on: drive_record(bench, 3, on, OK, took),
                           strb=0b0111)
    await expect(bench, 3, VALID | 0x222, "write in the record clock of a probe slot")
    await bench.write(lag_reg(3), 0)
    set_align(bench, 3, phase_7(70))
    await copy(bench, 3)
    await write_in_clock_3(bench, lag_reg(3), 0x111, lambda on: drive_record(bench, 3, on, DIVERGING), strb=0b0011)
    await expect(bench, 3, 0x111, "write in the record clock of a refusal on phase 7")

    # Clear VALID, PROBE and PROBED everywhere with ENG_LAG, also in the record clock of a probe slot
    await start_probe(bench, 1, 70)
    set_align(bench, 1, 8 * 71, held=1)
    took = await copy(bench, 1)
    await write_in_clock_3(bench, ENG_LAG, 0x430, lambda on: drive_record(bench, 1, on, OK, took), strb=0b0001)
    await expect(bench, 0, 8 * 71, "PROBED after a write to ENG_LAG")
    await expect(bench, 1, probe_delay, "probe slot recorded in the clock of a write to ENG_LAG")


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

    # Learn after a write without strobes between clock W and the record
    for branch in (1, 2):
        await bench.write(lag_reg(branch), 0)
    set_align(bench, 1, 261)
    took = await copy(bench, 1)
    await bench.write(lag_reg(1), VALID | 999, strb=0)
    await check(1, 0, "ENG_BR_LAG written with pstrb 0")
    await record(bench, 1, OK, took)
    await check(1, VALID | 261, "successful slot after an ENG_BR_LAG write with pstrb 0")
    set_align(bench, 2, 300)
    took = await copy(bench, 2)
    await bench.write(lag, 0x521, strb=0)
    assert await bench.read(lag) == 0x430
    await record(bench, 2, OK, took)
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
