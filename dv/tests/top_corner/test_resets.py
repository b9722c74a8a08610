# Reset and soft reset in mid-traffic, and reset in the middle of a bank swap

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from corner_util import (REGISTER_WAIT_STATES, branch_address, carrier_address, enable_carriers,
                         first_difference, load_lanes, Recorder, reset, run_corner, short_carriers,
                         TimedApb, value)
from tb.bench import CLOCK_PS, Bench

BRANCHES = 4
SYNC_STAGES = 2


async def start(dut, carriers, first=True):
    """Reset, enable every carrier of every branch and start the sources and the recorder."""
    await reset(dut, first)
    await ClockCycles(dut.clk, 4)
    apb = TimedApb(dut)
    for branch in range(BRANCHES):
        await enable_carriers(apb, branch, carriers)
    bench = Bench(dut, BRANCHES)
    recorder = Recorder(dut)
    await FallingEdge(dut.clk)
    load_lanes(bench, range(BRANCHES), carriers)
    bench.start()
    recorder.start()
    return apb, bench, recorder


def unpack_pair(word):
    """Two (I, Q) samples of a packed DAC word."""
    samples = []
    for slot in range(2):
        part = (word >> (32 * slot)) & 0xFFFFFFFF
        real = ((part & 0xFFFF) ^ 0x8000) - 0x8000
        imag = ((part >> 16) ^ 0x8000) - 0x8000
        samples.append((real, imag))
    return samples


def check_quiet(dut, where):
    """No port may accept a transfer and the DAC outputs must be zero."""
    ready = dut.s_axis_tready.value
    assert ready.is_resolvable and int(ready) == 0, f"tready {ready} {where}"
    assert int(dut.pready.value) == 0, f"pready high {where}"
    assert dut.dac_data.value.is_resolvable and int(dut.dac_data.value) == 0, f"dac_data not zero {where}"
    assert int(dut.dac_valid.value) == 0, f"dac_valid high {where}"
    assert int(dut.irq.value) == 0, f"irq high {where}"


@cocotb.test()
async def reset_in_traffic(dut):
    """rst_n alone in mid-traffic, with an APB write in flight, and a read in the first clock after."""
    carriers = short_carriers(samples=3000)
    apb, bench, recorder = await start(dut, carriers)
    await apb.write(value("SDF_SCRATCH"), 0xCAFE0001)
    await apb.write(branch_address(1, "SDF_BR_EVT_ENABLE"), 0xF)
    await apb.write(branch_address(2, "SDF_BR_CFR_THRESHOLD", 0), 0x1000)
    await ClockCycles(dut.clk, 600)

    # Assert rst_n away from a clock edge while a write is in its access phase
    await FallingEdge(dut.clk)
    await apb.setup(value("SDF_SCRATCH"), True, 0x12345678)
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    await Timer(CLOCK_PS // 3, unit="ps")
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    check_quiet(dut, "100 ps after rst_n fell")
    for clock in range(20):
        await FallingEdge(dut.clk)
        check_quiet(dut, f"in clock {clock} of reset")
    apb.idle()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut._log.info("rst_n held for 21 clocks in mid-traffic, ports quiet")

    # Check the ports until the release has propagated
    for stage in range(SYNC_STAGES - 1):
        await FallingEdge(dut.clk)
        check_quiet(dut, f"{stage + 1} clocks after release")
    await FallingEdge(dut.clk)
    release = get_sim_time("ps")

    # Read in the first clock after the release has propagated
    data, error, waits = await apb.transfer(value("SDF_ID"), False, drive_now=True)
    assert not error and data == value("SDF_ID_RESET"), f"first read after reset: 0x{data:x}, {error}"
    assert waits == REGISTER_WAIT_STATES, f"first read after reset took {waits} wait states"
    dut._log.info("ID read in the first clock after reset, %d wait states", waits)

    # Check the reset values and the abandoned write
    assert await apb.read(value("SDF_SCRATCH")) == 0, "SCRATCH kept a value through reset"
    for branch in range(BRANCHES):
        assert await apb.read(branch_address(branch, "SDF_BR_GROUP")) == 0
        assert await apb.read(branch_address(branch, "SDF_BR_EVT_ENABLE")) == 0
        assert await apb.read(branch_address(branch, "SDF_BR_CFR_THRESHOLD", 0)) == 0xFFFF
        assert await apb.read(branch_address(branch, "SDF_BR_CNT_UNDERFLOW", 0)) == 0
        for carrier in range(4):
            assert await apb.read(carrier_address(0, branch, carrier, "SDF_CAR_CTRL")) == 0
    status = await apb.read(branch_address(0, "SDF_BR_STATUS"))
    assert status & value("SDF_BR_STATUS_BYPASS_MASK"), f"BR_STATUS 0x{status:x}: not in bypass"
    assert not status & value("SDF_BR_STATUS_SWAP_BUSY_MASK")

    # Check that the cadence counts from the first clock after release
    await apb.write(carrier_address(0, 3, 2, "SDF_CAR_CTRL"), 1)
    await ClockCycles(dut.clk, 30)
    first = recorder.index_after(release - CLOCK_PS // 2)
    ready = recorder.branch_ready(3)[first:]
    assert np.all(recorder.branch_ready(0)[first:] == 0), "tready of a disabled carrier after reset"
    accepted = np.nonzero(ready & 0b0100)[0]
    assert len(accepted) > 5, "carrier 2 of branch 3 never accepted after it was enabled"
    phases = set(int(index) % 3 for index in accepted)
    assert phases == {0}, f"tready off the cadence that starts at the release: offsets {sorted(phases)}"
    assert np.all(ready[accepted[0]:] & 0b1011 == 0), "tready of a carrier that is still disabled"
    dut._log.info("carrier accepted on the cadence counted from the first clock after release")


async def soft_reset_run(dut, carriers, branch, apply, first):
    """One run with the soft reset of `branch` set and cleared at fixed clocks.

    Without `apply` the same writes carry zero, so the APB timing is the same as with it.
    """
    apb, bench, recorder = await start(dut, carriers, first)
    await ClockCycles(dut.clk, 900)
    control = branch_address(branch, "SDF_BR_CTRL")
    await apb.write(control, int(apply))
    set_time = apb.completed

    # Replace the branch's input with zeros, so any stale sample after the soft reset shows
    if apply:
        for carrier in range(4):
            lane = bench.lane(branch, carrier)
            remaining = lane.pending()
            lane.position = len(lane.i)
            lane.load(np.zeros(remaining), np.zeros(remaining))
    reading = await apb.read(control)
    assert reading == int(apply), f"BR_CTRL reads {reading} during soft reset"
    group = await apb.read(branch_address(branch, "SDF_BR_GROUP"))
    assert group == sum(carrier.group << index for index, carrier in enumerate(carriers))
    await ClockCycles(dut.clk, 400)

    # Place the clearing write so that its completion is followed by a cadence clock
    other = (branch + 1) % BRANCHES
    while True:
        await FallingEdge(dut.clk)
        if int(dut.s_axis_tready.value) >> (4 * other) & 1:
            break
    await ClockCycles(dut.clk, 1, rising=False)
    await apb.write(control, 0)
    clear_time = apb.completed

    # Read in the first clock after the clearing write
    data, error, _ = await apb.transfer(value("SDF_ID"), False, drive_now=True)
    assert not error and data == value("SDF_ID_RESET")
    await ClockCycles(dut.clk, 1500)
    recorder.stop()
    bench.stop()
    return recorder, set_time, clear_time


@cocotb.test()
async def soft_reset_each_branch(dut):
    """Each branch's soft reset alone in mid-traffic leaves every other branch bit-identical."""
    carriers = short_carriers(samples=1200)
    reference, _, _ = await soft_reset_run(dut, carriers, 0, apply=False, first=True)
    reference_data = [reference.branch_data(branch) for branch in range(BRANCHES)]
    assert all(np.all(reference.branch_valid(branch)[100:] == 1) for branch in range(BRANCHES))

    for branch in range(BRANCHES):
        record, set_time, clear_time = await soft_reset_run(dut, carriers, branch, apply=True, first=False)
        set_index = record.index_after(set_time)
        clear_index = record.index_after(clear_time)

        # Check the other branches against the run without soft reset
        for other in range(BRANCHES):
            if other == branch:
                continue
            difference = first_difference(record.branch_data(other), reference_data[other])
            assert difference is None, (f"soft reset of branch {branch} changed branch {other} "
                                        f"at record {difference}")

        # Check the branch itself against the access clocks of the two writes
        # Access clock 6 of a write is the first record after its completion.
        valid = record.branch_valid(branch)
        ready = record.branch_ready(branch)
        data = record.branch_data(branch)
        set_clock5 = set_index - 1
        clear_clock5 = clear_index - 1
        transitions = list(np.nonzero(np.diff(valid[100:]))[0] + 101)
        dut._log.info("branch %d: access clock 6 of the setting write at record %d, of the clearing "
                      "write at record %d, dac_valid changes at records %s",
                      branch, set_index, clear_index, transitions)
        assert transitions == [set_index, clear_index], (
            f"dac_valid of branch {branch} changes at records {transitions}, expected to fall and rise "
            f"in access clock 6 of the writes (records {set_index} and {clear_index})")
        assert np.all(ready[set_clock5:clear_clock5] == 0), "tready high during soft reset"
        nonzero = [index for index in range(set_index, clear_index) if data[index] != 0]
        assert not nonzero, (f"dac_data of branch {branch} not zero during soft reset at records "
                             f"{nonzero[:3]}, {len(nonzero)} in all, from access clock 6 on")

        # Check the carrier transfers after the combiner's flush of 22 clocks
        flush_end = clear_clock5 + 21
        assert np.all(ready[clear_clock5:flush_end + 1] == 0), "tready high during the flush"
        others = record.branch_ready((branch + 1) % BRANCHES)
        after = slice(flush_end + 1, len(ready))
        assert np.all(ready[after] == others[after]), "tready off the common cadence after soft reset"
        first_ready = flush_end + 1 + int(np.nonzero(ready[after])[0][0])
        assert first_ready - flush_end <= 3 and ready[first_ready] == 0xF, (
            f"first carrier transfer {first_ready - flush_end} clocks after the flush")
        dut._log.info("branch %d: first carrier transfer %d clocks after dac_valid returned",
                      branch, first_ready - clear_index)

        # Check that the flushed datapath gives zeros only
        stale = [index for index in range(clear_index + 1, len(data)) if data[index] != 0]
        assert not stale, f"branch {branch} output after soft reset not flushed, first at record {stale[0]}"
        dut._log.info("soft reset of branch %d: others bit-identical, output flushed, "
                      "transfer and read in the first clock after", branch)


@cocotb.test()
async def reset_during_swap(dut):
    """rst_n in the middle of a bank swap leaves a consistent bank, and a later swap and rollback work."""
    carriers = short_carriers(samples=2400)
    branch = 2
    apb, bench, recorder = await start(dut, carriers)
    lut = value("SDF_LUT_BASE", branch)
    status_address = branch_address(branch, "SDF_BR_STATUS")
    pattern = [(0x4000 + 37 * entry) & 0x1FFFF for entry in range(128)]

    async def write_shadow():
        for word, data in enumerate(pattern):
            await apb.write(lut + value("SDF_LUT_OFFSET", 0, word >> 1, word & 1), data)

    def field(status, name):
        return (status & value(f"SDF_BR_STATUS_{name}_MASK")) >> value(f"SDF_BR_STATUS_{name}_SHIFT")

    initial = await apb.read(status_address)
    dut._log.info("BR_STATUS after reset 0x%02x", initial)
    assert field(initial, "BYPASS") == 1 and field(initial, "ROLLBACK_VALID") == 0
    await write_shadow()

    command = branch_address(branch, "SDF_BR_CMD")
    swap = value("SDF_BR_CMD_SWAP_MASK")
    rollback = value("SDF_BR_CMD_ROLLBACK_MASK")
    for delay in (0, 5, 30, 50):
        await apb.write(command, swap)
        busy = await apb.read(status_address)
        if delay == 0:
            await apb.write(command, swap, expect_error=True)
            await apb.write(command, swap | rollback, expect_error=True)
            dut._log.info("swap while busy and swap with rollback answered PSLVERR")
        await ClockCycles(dut.clk, delay)
        await Timer(CLOCK_PS // 4, unit="ps")
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)
        status = await apb.read(status_address)
        dut._log.info("reset %d clocks after the swap read (BR_STATUS 0x%02x then): BR_STATUS 0x%02x",
                      delay, busy, status)
        assert field(busy, "SWAP_BUSY") == 1, "SWAP_BUSY not set right after the swap command"
        assert status == initial, f"BR_STATUS 0x{status:x} after reset in a swap, 0x{initial:x} after reset"
        shadow = [await apb.read(lut + value("SDF_LUT_OFFSET", 0, entry, 0)) for entry in range(4)]
        assert shadow == [pattern[2 * entry] for entry in range(4)], f"shadow bank changed: {shadow}"

    # Swap completely and check the installed bank
    await apb.write(branch_address(branch, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
    await apb.write(branch_address(branch, "SDF_BR_CMD"), value("SDF_BR_CMD_SWAP_MASK"))
    for _ in range(200):
        flags = await apb.read(branch_address(branch, "SDF_BR_EVT_FLAG"))
        if flags & value("SDF_EVT_SWAP_DONE_MASK"):
            break
    assert flags & value("SDF_EVT_SWAP_DONE_MASK"), "no SWAP_DONE after a full swap"
    status = await apb.read(status_address)
    dut._log.info("BR_STATUS after a full swap 0x%02x", status)
    assert field(status, "BYPASS") == 0 and field(status, "SWAP_BUSY") == 0
    assert field(status, "ROLLBACK_VALID") == 1 and field(status, "ROLLBACK_BYPASS") == 1
    assert field(status, "ACTIVE_BANK") != field(initial, "ACTIVE_BANK")
    active = lut + value("SDF_LUT_ACTIVE")
    installed = [await apb.read(active + value("SDF_LUT_OFFSET", 0, word >> 1, word & 1)) for word in range(16)]
    expected = [data - (1 << 18) if data & (1 << 17) else data for data in pattern[:16]]
    assert [word - (1 << 32) if word & (1 << 31) else word for word in installed] == expected

    # Roll back to bypass and compare with an untouched branch on the same input
    await apb.write(branch_address(branch, "SDF_BR_CMD"), value("SDF_BR_CMD_ROLLBACK_MASK"))
    for _ in range(200):
        status = await apb.read(status_address)
        if not field(status, "SWAP_BUSY"):
            break
    assert field(status, "BYPASS") == 1, f"rollback to the bypass state left BR_STATUS 0x{status:x}"
    # Empty both branches' lanes first, so neither takes leftover samples while the other is off
    for other in (0, branch):
        for carrier in range(4):
            lane = bench.lane(other, carrier)
            lane.position = len(lane.i)
    for other in (0, branch):
        await enable_carriers(apb, other, carriers, tune=False)
    await ClockCycles(dut.clk, 300)
    await FallingEdge(dut.clk)
    mark = len(recorder.data)
    load_lanes(bench, (0, branch), carriers)
    await ClockCycles(dut.clk, 900)
    mine = recorder.branch_data(branch)[mark:]
    untouched = recorder.branch_data(0)[mark:]
    difference = first_difference(mine, untouched)
    if difference is not None:
        words = [(int(mine[index]), int(untouched[index])) for index in range(difference, difference + 3)]
        pairs = [(unpack_pair(first), unpack_pair(second)) for first, second in words]
        first = np.array([complex(*sample) for word in mine for sample in unpack_pair(int(word))])
        second = np.array([complex(*sample) for word in untouched for sample in unpack_pair(int(word))])
        error = np.max(np.abs(first - second))
        ratio = np.sqrt(np.sum(np.abs(first) ** 2) / max(np.sum(np.abs(second) ** 2), 1))
        lags = list(range(-8, 9))
        errors = [np.max(np.abs(np.roll(first, -lag)[40:-40] - second[40:-40])) for lag in lags]
        best = int(np.argmin(errors))
        gain = np.vdot(second, first) / max(np.vdot(second, second).real, 1)
        dut._log.info("branch %d against branch 0: largest difference %.0f LSB when shifted by %d samples, "
                      "complex gain %.5f%+.5fj", branch, errors[best], lags[best], gain.real, gain.imag)
        raise AssertionError(f"output after rollback to bypass differs from branch 0 from record "
                             f"{difference} after the load: branch {branch} and branch 0 give {pairs}; "
                             f"largest difference {error:.0f} LSB, RMS ratio {ratio:.5f}")
    dut._log.info("reset in a swap left a consistent bank; swap and rollback to bypass work")


def test_resets():
    run_corner("test_resets", BRANCHES, "system-corner4")
