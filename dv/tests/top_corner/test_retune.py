# Carrier retune and disable on one branch while the others run

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from corner_util import (Adapter, branch_address, carrier_address, first_difference, load_lanes,
                         Recorder, reset, run_corner, short_carriers, TimedApb)
from nr.program import CfrSettings, Port, expected_rms, program_carriers, program_cfr
from nr.waveform import nco_word
from tb.bench import Bench

BRANCHES = 4
CHANGED = 2
RETUNED = 1
DISABLED = 3
NEW_OFFSET_MHZ = -95.0


async def run_once(dut, carriers, apply, first):
    """Program CFR on every branch, feed the same frame everywhere and change branch 2 in flight."""
    await reset(dut, first)
    await ClockCycles(dut.clk, 4)
    apb = TimedApb(dut)
    port = Port(Adapter(apb))
    settings = CfrSettings()
    for branch in range(BRANCHES):
        await program_carriers(port, branch, carriers)
        await program_cfr(port, branch, settings, expected_rms(carriers))

    bench = Bench(dut, BRANCHES)
    recorder = Recorder(dut)
    await FallingEdge(dut.clk)
    load_lanes(bench, range(BRANCHES), carriers)
    bench.start()
    recorder.start()
    await apb.write(branch_address(CHANGED, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
    await ClockCycles(dut.clk, 1500)

    # Retune one carrier and disable another, or rewrite the same values
    group = carriers[RETUNED].group
    frequency = nco_word((NEW_OFFSET_MHZ if apply else carriers[RETUNED].offset_mhz) * 1e6)
    await apb.write(carrier_address(group, CHANGED, RETUNED, "SDF_CAR_FREQ"), frequency)
    retune_index = recorder.index_after(apb.completed)
    await ClockCycles(dut.clk, 600)
    group = carriers[DISABLED].group
    await apb.write(carrier_address(group, CHANGED, DISABLED, "SDF_CAR_CTRL"), 0 if apply else 1)
    disable_index = recorder.index_after(apb.completed)
    await ClockCycles(dut.clk, 2500)
    flags = await apb.read(branch_address(CHANGED, "SDF_BR_EVT_FLAG"))
    recorder.stop()
    bench.stop()
    return recorder, retune_index, disable_index, flags


@cocotb.test()
async def retune_and_disable(dut):
    """Other branches stay bit-identical to a run without the change."""
    carriers = short_carriers(samples=2000)
    reference, _, _, _ = await run_once(dut, carriers, apply=False, first=True)
    record, retune_index, disable_index, flags = await run_once(dut, carriers, apply=True, first=False)

    for branch in range(BRANCHES):
        difference = first_difference(record.branch_data(branch), reference.branch_data(branch))
        if branch != CHANGED:
            assert difference is None, f"branch {branch} changed at record {difference}"
        else:
            assert difference is not None, "the retune did not change branch 2"
            assert difference > retune_index, f"branch 2 changed at {difference}, before the retune"
            dut._log.info("branch 2 departs from the reference %d clocks after the retune",
                          difference - retune_index)

    # Check that the disabled carrier takes nothing and counts no underflow
    ready = record.branch_ready(CHANGED)
    assert np.all(ready[disable_index + 1:] & (1 << DISABLED) == 0), "disabled carrier still ready"
    assert np.any(ready[:disable_index] & (1 << DISABLED)), "carrier 3 never ready before"
    underflow = flags & (1 << DISABLED)
    dut._log.info("branch 2 flags after the change 0x%x", flags)
    assert not underflow, "a disabled carrier counted an underflow"
    dut._log.info("retune and disable on branch 2 left branches 0, 1 and 3 bit-identical")


def test_retune():
    run_corner("test_retune", BRANCHES, "system-corner4")
