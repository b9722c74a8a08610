# NCO phase sync across the four branches

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from corner_util import (Recorder, TimedApb, branch_address, carrier_address, reset, run_corner,
                         short_carriers, value)
from model.branch import tail_latency
from nr.waveform import nco_word
from tb.bench import Bench

BRANCHES = 4
ALL_BRANCHES = (1 << BRANCHES) - 1
TONE_MHZ = 31.25
TONE_LEVEL = 6000
PHASES = (0x2000_0000, 0x9876_5432)

# The load reaches the combiner output in access clock 16 and the DAC tail_latency() clocks later.
# Access clock 6 is the first record after a write completes.
SYNC_TO_DAC = 16 + tail_latency() - 6

# Clocks after a soft reset release until a constant input has filled the filters again
SETTLE = 400


async def start(dut, first, traffic=False, clocks=24000):
    """Reset, a constant input on carrier 0 of every branch at one frequency, and the recorder.

    With traffic, carrier 1 of every branch also carries the first samples of an NR carrier.
    CFR stays off and the DPD stays in bypass, so the DAC shows the combiner's sum.
    """
    await reset(dut, first)
    await ClockCycles(dut.clk, 4)
    apb = TimedApb(dut)
    nr = short_carriers(samples=clocks // 3)[0] if traffic else None
    for branch in range(BRANCHES):
        await apb.write(carrier_address(0, branch, 0, "SDF_CAR_FREQ"), nco_word(TONE_MHZ * 1e6))
        await apb.write(carrier_address(0, branch, 0, "SDF_CAR_CTRL"), 1)
        await apb.write(branch_address(branch, "SDF_BR_NCO_PHASE", 0), PHASES[0])
        if traffic:
            await apb.write(carrier_address(0, branch, 1, "SDF_CAR_FREQ"), nco_word(-40.0e6))
            await apb.write(carrier_address(0, branch, 1, "SDF_CAR_CTRL"), 1)
    bench = Bench(dut, BRANCHES)
    recorder = Recorder(dut)
    await FallingEdge(dut.clk)
    periods = clocks // 3
    for branch in range(BRANCHES):
        bench.lane(branch, 0).load(np.full(periods, TONE_LEVEL), np.zeros(periods))
        if traffic:
            bench.lane(branch, 1).load(nr.samples.real[:periods], nr.samples.imag[:periods])
    bench.start()
    recorder.start()
    return apb, bench, recorder


async def sync(apb, recorder, branches=ALL_BRANCHES, carriers=0b0001, drive_now=False):
    """Write NCO_SYNC and return the record where the loaded phase reaches the DAC."""
    word = (branches << value("SDF_NCO_SYNC_BRANCH_SHIFT")) | (carriers << value("SDF_NCO_SYNC_CARRIER_SHIFT"))
    _, error, _ = await apb.transfer(value("SDF_NCO_SYNC"), True, word, drive_now=drive_now)
    assert not error, "NCO_SYNC refused"
    return recorder.index_after(apb.completed) + SYNC_TO_DAC


def equal(recorder, branches, start, stop):
    """True when the listed branches send the same DAC words in every record of the range."""
    data = [recorder.branch_data(branch)[start:stop] for branch in branches]
    assert all(len(words) == stop - start for words in data), "recording too short"
    return all(np.array_equal(data[0], words) for words in data[1:])


async def soft_reset(apb, branch, hold=200):
    control = branch_address(branch, "SDF_BR_CTRL")
    await apb.write(control, 1)
    await ClockCycles(apb.dut.clk, hold)
    await apb.write(control, 0)
    return apb.completed


@cocotb.test()
async def sync_after_soft_reset(dut):
    """After a soft reset of one branch and a sync, the four branches carry the tone with one phase."""
    apb, bench, recorder = await start(dut, first=True)
    await ClockCycles(dut.clk, 600)
    now = len(recorder.data)
    assert not equal(recorder, range(BRANCHES), now - 200, now), (
        "the branches agree before any sync, so the test cannot see the sync")

    # Sync every branch and look at the DAC clock where it lands
    landing = await sync(apb, recorder)
    await ClockCycles(dut.clk, 600)
    dut._log.info("first sync lands at record %d", landing)
    assert equal(recorder, range(BRANCHES), landing, landing + 400), "branches differ after the sync"
    assert not equal(recorder, range(BRANCHES), landing - 1, landing), (
        "branches already agree in the clock before the sync lands")

    # Soft reset branch 2 alone: its phase restarts from zero
    release = recorder.index_after(await soft_reset(apb, 2))
    await ClockCycles(dut.clk, SETTLE + 400)
    assert equal(recorder, (0, 1, 3), release, release + SETTLE + 400), "a soft reset moved another branch"
    assert not equal(recorder, (0, 2), release + SETTLE, release + SETTLE + 400), (
        "branch 2 kept the phase through its soft reset")
    dut._log.info("soft reset of branch 2 released at record %d, its phase restarted", release)

    # Soft reset it again and sync in the first clock after the clearing write
    release = recorder.index_after(await soft_reset(apb, 2))
    landing = await sync(apb, recorder, drive_now=True)
    await ClockCycles(dut.clk, SETTLE + 600)
    dut._log.info("soft reset released at record %d, sync in the next clock lands at %d", release, landing)
    assert equal(recorder, range(BRANCHES), release + SETTLE, release + SETTLE + 600), (
        "branch 2 differs after a sync in the first clock after its soft reset")
    recorder.stop()
    bench.stop()


@cocotb.test()
async def sync_during_soft_reset(dut):
    """A branch in soft reset ignores the sync, and the next sync aligns it with the others."""
    apb, bench, recorder = await start(dut, first=True)
    await ClockCycles(dut.clk, 300)
    await sync(apb, recorder)
    for branch in range(BRANCHES):
        await apb.write(branch_address(branch, "SDF_BR_NCO_PHASE", 0), PHASES[1])

    # Sync with branch 3 in soft reset
    control = branch_address(3, "SDF_BR_CTRL")
    await apb.write(control, 1)
    landing = await sync(apb, recorder, drive_now=True)
    await ClockCycles(dut.clk, 100)
    await apb.write(control, 0)
    release = recorder.index_after(apb.completed)
    await ClockCycles(dut.clk, SETTLE + 400)
    dut._log.info("sync during the soft reset of branch 3 lands at %d, release at %d", landing, release)
    assert equal(recorder, (0, 1, 2), landing, release + SETTLE + 400), "branches 0 to 2 differ"
    assert not equal(recorder, (0, 3), release + SETTLE, release + SETTLE + 400), (
        "branch 3 took a sync written during its soft reset")

    # Sync again and check that all four agree
    landing = await sync(apb, recorder)
    await ClockCycles(dut.clk, 600)
    assert equal(recorder, range(BRANCHES), landing, landing + 400), "branches differ after the second sync"
    recorder.stop()
    bench.stop()


async def traffic_run(dut, carriers, first):
    """A run with an NR carrier beside the tone and one NCO_SYNC write of the given carriers on branch 0."""
    apb, bench, recorder = await start(dut, first=first, traffic=True)
    await ClockCycles(dut.clk, 1500)
    landing = await sync(apb, recorder, branches=0b0001, carriers=carriers)
    await ClockCycles(dut.clk, 1500)
    recorder.stop()
    bench.stop()
    return recorder, landing


@cocotb.test()
async def sync_in_traffic(dut):
    """A sync of the tone on branch 0 in traffic keeps the latency and leaves the NR carrier unchanged."""
    reference, landing = await traffic_run(dut, 0, first=True)
    synced, landing_synced = await traffic_run(dut, 0b0001, first=False)
    assert landing == landing_synced, "the two runs placed the sync at different records"

    # Every other branch, and branch 0 before the landing, are bit-identical
    for branch in range(1, BRANCHES):
        assert np.array_equal(reference.branch_data(branch), synced.branch_data(branch)), (
            f"the sync on branch 0 changed branch {branch}")
    before = reference.branch_data(0)[:landing]
    assert np.array_equal(before, synced.branch_data(0)[:landing]), "branch 0 changed before the sync landed"

    # After the landing only the tone's phase differs, so the difference has the tone's constant size
    def samples(words):
        out = []
        for word in words:
            for slot in range(2):
                part = (int(word) >> (32 * slot)) & 0xFFFFFFFF
                real = ((part & 0xFFFF) ^ 0x8000) - 0x8000
                imag = ((part >> 16) ^ 0x8000) - 0x8000
                out.append(complex(real, imag))
        return np.array(out)

    stop = landing + 1200
    difference = samples(synced.branch_data(0)[landing:stop]) - samples(reference.branch_data(0)[landing:stop])
    size = np.abs(difference)
    dut._log.info("after the landing at record %d the difference is %.1f to %.1f LSB",
                  landing, size.min(), size.max())
    assert size.max() > 100, "the sync did not move the tone"
    assert size.max() - size.min() < 8, "the difference is not the tone alone, so the NR carrier changed"


def test_nco_sync():
    run_corner("test_nco_sync", BRANCHES, "nco-sync")
