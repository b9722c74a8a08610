# AXI4-Stream underflow: sticky flag, counter, interrupt and zero insertion

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from corner_util import (branch_address, enable_carriers, first_difference, Recorder, reset,
                         run_corner, short_carriers, TimedApb, value)
from tb.bench import Bench

BRANCHES = 4
GAPS = {1: (300, 301, 700), 3: (900,)}


@cocotb.test()
async def underflow(dut):
    """Missing samples count per carrier, raise the enabled interrupt and enter as zeros."""
    carriers = short_carriers(samples=2400)
    await reset(dut, first=True)
    await ClockCycles(dut.clk, 4)
    apb = TimedApb(dut)
    for branch in (0, 1):
        await enable_carriers(apb, branch, carriers, tune=False)
    await apb.write(branch_address(0, "SDF_BR_EVT_ENABLE"), 1 << 1)
    await apb.write(branch_address(1, "SDF_BR_EVT_ENABLE"), 0xF)

    # Start both branches on one clock, branch 1 with explicit zeros where branch 0 has gaps
    bench = Bench(dut, BRANCHES)
    recorder = Recorder(dut)
    await FallingEdge(dut.clk)
    for index, carrier in enumerate(carriers):
        valid = np.ones(len(carrier.samples), dtype=bool)
        zeroed = carrier.samples.copy()
        for position in GAPS.get(index, ()):
            valid[position] = False
            zeroed[position] = 0
        bench.lane(0, index).load(carrier.samples.real, carrier.samples.imag, valid)
        bench.lane(1, index).load(zeroed.real, zeroed.imag)
    bench.start()
    recorder.start()
    mark = len(recorder.data)

    # Clear what the empty lanes counted before the load
    for branch in (0, 1):
        await apb.write(branch_address(branch, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
        for carrier in range(4):
            await apb.write(branch_address(branch, "SDF_BR_CNT_UNDERFLOW", carrier), 0)
    assert int(dut.irq.value) == 0, "irq set before any gap"
    while bench.lane(0, 3).pending() > 1000:
        await ClockCycles(dut.clk, 100)

    # Check the counters, flags and interrupts while the lanes still run
    counts = [await apb.read(branch_address(0, "SDF_BR_CNT_UNDERFLOW", carrier)) for carrier in range(4)]
    flags = await apb.read(branch_address(0, "SDF_BR_EVT_FLAG"))
    pending = await apb.read(branch_address(0, "SDF_BR_EVT_PENDING"))
    other_flags = await apb.read(branch_address(1, "SDF_BR_EVT_FLAG"))
    idle_flags = await apb.read(branch_address(2, "SDF_BR_EVT_FLAG"))
    irq_status = await apb.read(value("SDF_IRQ_STATUS"))
    dut._log.info("branch 0 underflow counts %s, flags 0x%x, pending 0x%x, IRQ_STATUS 0x%x",
                  counts, flags, pending, irq_status)
    assert counts == [0, 3, 0, 1], f"underflow counts {counts}"
    assert flags & 0xF == 0b1010, f"underflow flags 0x{flags:x}"
    assert pending == 0b0010, f"pending 0x{pending:x}"
    assert other_flags == 0, f"branch 1 flags 0x{other_flags:x} without gaps"
    assert idle_flags == 0, f"disabled carriers of branch 2 flagged 0x{idle_flags:x}"
    assert irq_status == 0b0001 and int(dut.irq.value) == 0b0001, f"irq {int(dut.irq.value):b}"

    # Clear with a zero strobe, then with the flag's own byte
    flag_address = branch_address(0, "SDF_BR_EVT_FLAG")
    await apb.write(flag_address, 0xFF, strobe=0)
    assert await apb.read(flag_address) & 0xF == 0b1010, "a write without strobes cleared a flag"
    mark_clear = len(recorder.irq)
    await apb.write(flag_address, 1 << 1, strobe=0b0001)
    cleared = recorder.index_after(apb.completed)
    await ClockCycles(dut.clk, 4)
    # Check that irq falls in access clock 5 of the clearing write
    clock5 = cleared - 1
    irq = [value & 1 for value in recorder.irq[clock5 - 3:clock5 + 3]]
    dut._log.info("irq[0] from access clock 2 to 7 of the clearing write: %s", irq)
    assert irq == [1, 1, 1, 0, 0, 0], f"irq[0] {irq} over access clocks 2 to 7, expected to fall in 5"
    assert all(value & 1 for value in recorder.irq[mark_clear:clock5]), "irq[0] dropped before the clear"
    assert await apb.read(flag_address) & 0xF == 0b1000, "flag 3 lost or flag 1 kept"
    await apb.write(branch_address(0, "SDF_BR_CNT_UNDERFLOW", 1), 0, strobe=0b1000)
    assert await apb.read(branch_address(0, "SDF_BR_CNT_UNDERFLOW", 1)) == 0
    assert await apb.read(branch_address(0, "SDF_BR_CNT_UNDERFLOW", 3)) == 1

    # Compare the outputs while every lane still had samples
    while bench.lane(0, 0).pending() > 200:
        await ClockCycles(dut.clk, 100)
    end = len(recorder.data)
    gapped = recorder.branch_data(0)[mark:end]
    zeroed = recorder.branch_data(1)[mark:end]
    difference = first_difference(gapped, zeroed)
    assert difference is None, f"gap and explicit zero differ at record {difference}"
    assert any(word != 0 for word in gapped), "no output to compare"
    dut._log.info("underflow inserts exactly a zero sample over %d clocks", end - mark)


def test_underflow():
    run_corner("test_underflow", BRANCHES, "system-corner4")
