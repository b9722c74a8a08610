# Engine corner cases at the top level

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from engine_top import (BRANCHES, BUILD_BUSY, C_VALID, CANCELLED, CAPTURE, CLIPPED, COEF_INVALID,
                        COMPARE_PENDING, FP32_ONE, LOW_POWER, OBS_INVALID, OK, PREV_VALID,
                        SETTLE, SLOT_FULL, SWAP_CLOCKS, SWAP_DONE_EVENT, TIMEOUT, TRIP_EVENT, TRIPPED, TopRun,
                        carrier_plan, now_clock, outcome_text)
from model import engine as engine_model
from nr.waveform import nco_word
from tb.bench import resolved
from tests.top_corner.corner_util import branch_address, value

SLOT_REFUSAL = 2048

# A settle long enough to change the observation after a swap and before the next capture
SETTLE_LONG = 512
RETUNE_MHZ = -95.0
CARRIERS = carrier_plan(12 * SLOT_FULL)

# Middle of the capture, counted from the strobe
MID_CAPTURE = SETTLE + CAPTURE // 4

# Middle of the 24-term solve: capture, alignment at its limit (2 blocks, 937 usable samples),
# eleven accumulation passes and half of the 5,371-clock solve
MID_SOLVE = SETTLE + CAPTURE // 2 + 2 * (937 + 64) + 2 * (937 + 32) + 200 + 11 * (937 + 16) + 74 + 2700
SLOT_SOLVE = 28672

# The first slot can start up to a slot after the enable, and it swaps at its end
FIRST_SWAP_TIMEOUT = 3 * SLOT_FULL


class IrqWatch:
    """Clock of every rise of one branch's irq, with SWAP_DONE as its only enabled event."""

    def __init__(self, run, branch):
        self.run = run
        self.branch = branch
        self.rises = []
        self.task = None

    async def start(self):
        await self.run.engine.write(branch_address(self.branch, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
        await self.run.engine.write(branch_address(self.branch, "SDF_BR_EVT_ENABLE"), SWAP_DONE_EVENT)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.run.dut
        last = 0
        while True:
            await FallingEdge(dut.clk)
            level = (resolved(dut.irq.value) or 0) >> self.branch & 1
            if level and not last:
                self.rises.append(now_clock())
            last = level

    async def next_swap(self, timeout):
        """Wait for the next swap of the branch and return the clock of its request."""
        count = len(self.rises)
        limit = now_clock() + timeout
        while len(self.rises) == count:
            assert now_clock() < limit, f"branch {self.branch}: no swap by clock {limit}"
            await ClockCycles(self.run.dut.clk, 16)
        await self.run.engine.write(branch_address(self.branch, "SDF_BR_EVT_FLAG"), SWAP_DONE_EVENT)

        # swap_done follows the request by 65 clocks, and irq follows swap_done by 2
        return self.rises[count] - SWAP_CLOCKS - 2

    def stop(self):
        if self.task is not None:
            self.task.cancel()


async def snapshot(run, branch, terms):
    """Coefficient words, engine status, bank status and swap flag of one branch."""
    engine = run.engine
    flags = await engine.read(branch_address(branch, "SDF_BR_EVT_FLAG"))
    return {
        "coefficients": await engine.read_coefs(branch, terms),
        "status": await engine.status(branch),
        "active": await engine.active_bank(branch),
        "swapped": bool(flags & SWAP_DONE_EVENT),
    }


def check_unchanged(before, after, label):
    assert after["coefficients"] == before["coefficients"], f"{label}: coefficients changed"
    assert after["status"] == before["status"], (
        f"{label}: ENG_BR_STATUS 0x{before['status']:x} became 0x{after['status']:x}")
    assert after["active"] == before["active"], f"{label}: active bank changed"
    assert not after["swapped"], f"{label}: a swap or rollback completed"


async def adapting(dut, enabled, slot_len, basis=8, loop=True, settle=SETTLE, carrier_branches=(0, 1), first=True):
    """Reset, carriers on the given branches, engine programmed, adaptation enabled on `enabled` in order.

    The first branch enabled opens the slot grid alone, so it gets slot 0, and with two branches
    the other one gets slot 1 and they alternate from there.
    """
    run = TopRun(dut)
    await run.start(first=first, carriers=CARRIERS, loop=loop, carrier_branches=carrier_branches)
    await run.program(slot_len, basis=basis, settle=settle)
    for branch in range(BRANCHES):
        await run.engine.write(branch_address(branch, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
    for branch in enabled:
        await run.engine.control(branch, True)
    return run


async def refused_slot(run, branch, spacer, expected, label, change=None):
    """Apply `change` during the spacer's slot, then check the branch's next slot outcome."""
    engine = run.engine
    await run.next_strobe(spacer)
    if change is not None:
        await change()
    _, count = await engine.outcome(branch)
    before = await snapshot(run, branch, 8)
    strobe = await run.next_strobe(branch)
    await run.next_strobe(spacer)
    code, seen = await engine.outcome(branch)
    after = await snapshot(run, branch, 8)
    run.log.info(f"{label}: branch {branch} slot strobed in clock {strobe} ended {outcome_text(code)}")
    assert seen == (count + 1) & 0xFFFF, f"{label}: {seen - count} outcomes recorded for one slot"
    assert code in expected, f"{label}: outcome {outcome_text(code)}, expected {[outcome_text(e) for e in expected]}"
    check_unchanged(before, after, label)
    return code


@cocotb.test()
async def silent_and_low_power(dut):
    """Silent and very low-power captures, of either stream, are refused and change nothing."""
    run = await adapting(dut, [0, 1], SLOT_REFUSAL)
    loop = run.loop

    # Silence and then nearly silence the observation
    async def silent_observation():
        loop.gain[0] = 0
    await refused_slot(run, 0, 1, [LOW_POWER], "silent observation", silent_observation)

    async def faint_observation():
        loop.gain[0] = 0.001
    await refused_slot(run, 0, 1, [LOW_POWER], "observation 66 dB down", faint_observation)

    # Restore the observation and check that the slot then runs to its end
    async def restored():
        loop.gain[0] = 0.5
    await refused_slot(run, 0, 1, [TIMEOUT], "normal capture in a short slot", restored)

    # Turn the carriers of branch 0 down and then off, which silences both streams
    async def faint_reference():
        for carrier in range(4):
            group = CARRIERS[carrier].group
            await run.engine.write(value("SDF_CARRIER_BASE", group, 0, carrier) + value("SDF_CAR_GAIN"), 0x0008)
    await refused_slot(run, 0, 1, [LOW_POWER], "reference 66 dB down", faint_reference)

    async def silent_reference():
        for carrier in range(4):
            group = CARRIERS[carrier].group
            await run.engine.write(value("SDF_CARRIER_BASE", group, 0, carrier) + value("SDF_CAR_CTRL"), 0)
    await refused_slot(run, 0, 1, [LOW_POWER], "carriers disabled", silent_reference)
    run.stop()


@cocotb.test()
async def observation_saturation(dut):
    """A saturated observation is refused as clipped, and accepted once LIMIT allows the count."""
    run = await adapting(dut, [0, 1], SLOT_REFUSAL)
    loop = run.loop

    async def overdriven():
        loop.gain[0] = 8
    await refused_slot(run, 0, 1, [CLIPPED], "observation 24 dB over", overdriven)

    async def tolerant():
        await run.engine.set("ENG_CLIP", 0x7FFF | (0xFFFF << 16))
    await refused_slot(run, 0, 1, [TIMEOUT], "same observation with LIMIT 65535", tolerant)

    async def low_level():
        await run.engine.set("ENG_CLIP", 0x0100)
        loop.gain[0] = 0.5
    await refused_slot(run, 0, 1, [CLIPPED], "normal observation with LEVEL 256", low_level)
    run.stop()


@cocotb.test()
async def obs_valid_drop(dut):
    """obs_valid low for four clocks in the middle of a capture refuses it."""
    run = await adapting(dut, [0, 1], SLOT_REFUSAL)
    engine = run.engine
    loop = run.loop
    await run.next_strobe(1)
    _, count = await engine.outcome(0)
    before = await snapshot(run, 0, 8)
    strobe = await run.next_strobe(0)
    await run.wait_until(strobe + MID_CAPTURE)
    loop.valid = False
    await ClockCycles(dut.clk, 4)
    loop.valid = True
    run.log.info(f"obs_valid low from clock {strobe + MID_CAPTURE} for 4 clocks")
    await run.next_strobe(1)
    code, seen = await engine.outcome(0)
    assert seen == count + 1 and code == OBS_INVALID, f"outcome {outcome_text(code)} after a drop of obs_valid"
    check_unchanged(before, await snapshot(run, 0, 8), "obs_valid drop")
    run.stop()


@cocotb.test()
async def trip_in_capture(dut):
    """A PA trip in mid-capture refuses the slot and changes no coefficient."""
    run = await adapting(dut, [0, 1], SLOT_REFUSAL)
    engine = run.engine
    await run.next_strobe(1)
    _, count = await engine.outcome(0)
    before = await snapshot(run, 0, 8)
    strobe = await run.next_strobe(0)
    await run.wait_until(strobe + MID_CAPTURE - 4)
    await engine.write(branch_address(0, "SDF_BR_PROT_PEAK_LIMIT"), 1)
    run.log.info(f"peak limit of branch 0 set to 1 in clock {now_clock()}, {now_clock() - strobe} after the strobe")
    await run.next_strobe(1)
    code, seen = await engine.outcome(0)
    run.log.info(f"slot with a trip in its capture ended {outcome_text(code)}")
    assert seen == count + 1, f"{seen - count} outcomes for one slot"
    assert code == TRIPPED, f"outcome {outcome_text(code)} after a trip in mid-capture"
    check_unchanged(before, await snapshot(run, 0, 8), "trip in capture")
    flags = await engine.read(branch_address(0, "SDF_BR_EVT_FLAG"))
    assert flags & TRIP_EVENT, "no TRIP event on branch 0"
    run.stop()


@cocotb.test()
async def trip_in_solve(dut):
    """A PA trip in mid-solve of a 24-term slot refuses it and changes no coefficient."""
    run = await adapting(dut, [], SLOT_SOLVE, basis=24)
    engine = run.engine
    before = await snapshot(run, 0, run.max_basis)
    await engine.control(0, True)
    strobe = await run.next_strobe(0)
    await run.wait_until(strobe + MID_SOLVE - 4)
    await engine.write(branch_address(0, "SDF_BR_PROT_PEAK_LIMIT"), 1)
    run.log.info(f"peak limit of branch 0 set to 1 in clock {now_clock()}, {now_clock() - strobe} after the strobe")
    code, count = await run.wait_outcome(0, 0, timeout=2 * SLOT_SOLVE)
    await engine.control(0, False)
    energy = await engine.get_branch(0, "ENG_BR_X_ENERGY_LO") | (await engine.get_branch(0, "ENG_BR_X_ENERGY_HI") << 32)
    error = await engine.get_branch(0, "ENG_BR_NERR")
    run.log.info(f"slot ended {outcome_text(code)}, Ex {energy}, normalized error 0x{error:08x}")
    assert code == TRIPPED, f"outcome {outcome_text(code)} after a trip in mid-solve"
    assert energy != 0, "the slot ended before its accumulation, so the trip did not fall in the solve"
    assert error == 0, "the solve finished before the trip"
    check_unchanged(before, await snapshot(run, 0, run.max_basis), "trip in solve")
    run.stop()


@cocotb.test()
async def entry_loaded_refused(dut):
    """A branch loaded entry by entry has invalid coefficients, so its slots are refused until a build."""
    run = await adapting(dut, [], SLOT_REFUSAL)
    engine = run.engine

    # Load term 0 by hand and swap it in
    for entry in range(64):
        await engine.write(engine.lut_address(0, 0, entry, 0, False), 1024 * entry)
        await engine.write(engine.lut_address(0, 0, entry, 1, False), 0)
    await engine.write(branch_address(0, "SDF_BR_CMD"), 1)
    await ClockCycles(dut.clk, 2 * SWAP_CLOCKS)
    status = await engine.status(0)
    assert not status & C_VALID, f"ENG_BR_STATUS 0x{status:x}: C_VALID set after a software swap"

    # Adapt branch 0 beside branch 1 and see its slots refused without a strobe
    await engine.control(0, True)
    await engine.control(1, True)
    begin = now_clock()
    for _ in range(3):
        await run.next_strobe(1)
    code, count = await engine.outcome(0)
    strobes = [b for c, b in run.monitor.since(begin)]
    run.log.info(f"branch 0: {count} outcomes, last {outcome_text(code)}, strobes {strobes}")
    assert count >= 2 and code == COEF_INVALID, f"branch 0 ended {outcome_text(code)} after {count} slots"
    assert 0 not in strobes, "the switch turned to a branch with invalid coefficients"

    # Write coefficients and build them in a slot long enough for the build
    await engine.control(0, False)
    await engine.control(1, False)
    await ClockCycles(dut.clk, 2 * SLOT_REFUSAL)
    await engine.set("ENG_SLOT_LEN", SLOT_FULL)
    await engine.identity(0, run.max_basis)
    active = await engine.active_bank(0)
    await engine.set_branch(0, "ENG_BR_CMD", 1)
    for _ in range(SLOT_FULL // 32):
        status = await engine.status(0)
        if not status & BUILD_BUSY:
            break
        await ClockCycles(dut.clk, 64)
    code, after = await engine.outcome(0)
    run.log.info(f"build ended {outcome_text(code)}, ENG_BR_STATUS 0x{status:x}")
    assert not status & BUILD_BUSY, "BUILD_BUSY still high"
    assert code == OK and after == count + 1, f"build outcome {outcome_text(code)}"
    assert status & C_VALID, "C_VALID low after a build"
    assert await engine.active_bank(0) != active, "the build did not swap"

    # The next slot of the branch reaches the switch
    await engine.control(0, True)
    await run.next_strobe(0, timeout=2 * SLOT_FULL)
    run.stop()


@cocotb.test()
async def ownership_refusals(dut):
    """Software swap, rollback, shadow write, coefficient write and build are refused while the engine owns the branch."""
    run = await adapting(dut, [], SLOT_FULL)
    engine = run.engine
    active = await engine.active_bank(0)
    shadow = engine.lut_address(0, 5, 7, 0, False)
    await engine.control(0, True)
    strobe = await run.next_strobe(0)
    await run.wait_until(strobe + 1000)

    # Every path to the bank and store is closed
    assert await engine.engine_own(0), "ENGINE_OWN low in the middle of the branch's slot"
    await engine.write(branch_address(0, "SDF_BR_CMD"), 1, expect_error=True, label="BR_CMD.SWAP")
    await engine.write(branch_address(0, "SDF_BR_CMD"), 2, expect_error=True, label="BR_CMD.ROLLBACK")
    await engine.write(shadow, 0x155, expect_error=True, label="shadow LUT write")
    await engine.write_coef(0, 0, 0, FP32_ONE, expect_error=True)
    await engine.set_branch(0, "ENG_BR_CMD", 1, expect_error=True)
    assert await engine.engine_own(0), "ENGINE_OWN fell before the slot ended"
    assert await engine.active_bank(0) == active, "the refused swap changed the active bank"
    run.log.info(f"every refused access answered with PSLVERR by clock {now_clock()}")

    # Once adaptation is off and the slot has stopped, the same accesses are served
    await engine.control(0, False)
    for _ in range(SLOT_FULL // 64):
        if not await engine.engine_own(0):
            break
        await ClockCycles(dut.clk, 32)
    assert not await engine.engine_own(0), "ENGINE_OWN still high a slot after adaptation was cleared"
    await engine.write(shadow, 0x155)
    assert await engine.read(shadow) == 0x155
    run.stop()


@cocotb.test()
async def disable_then_manual_swap(dut):
    """Clearing ENABLE in mid-slot, then loading and swapping by hand, leaves the hand-loaded table live."""
    run = await adapting(dut, [], SLOT_FULL)
    engine = run.engine
    active = await engine.active_bank(0)
    await engine.control(0, True)
    strobe = await run.next_strobe(0)
    _, count = await engine.outcome(0)
    await run.wait_until(strobe + 6000)
    await engine.control(0, False)
    disabled = now_clock()

    # Wait for the slot to stop
    for _ in range(SLOT_FULL // 32):
        if not await engine.engine_own(0):
            break
        await ClockCycles(dut.clk, 16)
    assert not await engine.engine_own(0), "ENGINE_OWN still high a slot after adaptation was cleared"
    code, seen = await engine.outcome(0)
    run.log.info(f"ENABLE cleared in clock {disabled}, ownership released by clock {now_clock()}, "
                 f"outcome {outcome_text(code)}")
    assert seen == count + 1 and code == CANCELLED, f"outcome {outcome_text(code)} after clearing ENABLE"

    # Load terms 0 to 3 and swap
    table = np.array([[(2000 + 64 * term + entry) - 1j * (500 + entry) for entry in range(64)]
                      for term in range(4)])
    for term in range(4):
        for entry in range(64):
            await engine.write(engine.lut_address(0, term, entry, 0, False), int(table[term, entry].real))
            await engine.write(engine.lut_address(0, term, entry, 1, False), int(table[term, entry].imag))
    await engine.write(branch_address(0, "SDF_BR_CMD"), 1, label="BR_CMD.SWAP")
    await ClockCycles(dut.clk, 2 * SWAP_CLOCKS)
    assert await engine.active_bank(0) != active, "the manual swap did not flip the banks"

    # Let the rest of the old slot and one more pass, then read the live table
    await run.wait_until(strobe + 2 * SLOT_FULL)
    assert await engine.active_bank(0) != active, "a later swap flipped the banks back"
    live = await engine.read_lut(0, range(4), active=True)
    wrong = np.argwhere(live != table)
    assert len(wrong) == 0, f"live table differs from the hand-loaded one at {len(wrong)} entries, first {wrong[0]}"
    assert len(run.monitor.since(disabled)) == 0, "a strobe after adaptation was cleared"
    run.stop()


@cocotb.test()
async def back_to_back_slots(dut):
    """One branch alone gets consecutive slots, and after each swap the live table is that slot's build."""
    run = await adapting(dut, [], SLOT_FULL)
    engine = run.engine
    watch = IrqWatch(run, 0)
    await watch.start()
    basis = engine_model.default_basis()
    await engine.control(0, True)
    for slot in range(3):
        request = await watch.next_swap(FIRST_SWAP_TIMEOUT)

        # Read the status before the next slot's solve clears COMPARE_PENDING
        status = await engine.status(0)
        code, count = await engine.outcome(0)
        words = await engine.read_coefs(0, 8)
        coefficients = [(np.frombuffer(np.uint32(words[2 * t]).tobytes(), dtype=np.float32)[0],
                         np.frombuffer(np.uint32(words[2 * t + 1]).tobytes(), dtype=np.float32)[0])
                        for t in range(8)]
        live = await engine.read_lut(0, range(4), active=True)

        # Find the slot's node limit, which no register shows, among the limits a solve can give
        for limit in range(63, engine_model.NODE_MARGIN, -1):
            entries, saturated = engine_model.build_luts(coefficients, basis, 8, limit=limit)
            expected = entries[:4, :, 0] + 1j * entries[:4, :, 1]
            if np.array_equal(live, expected):
                break
        run.log.info(f"slot {slot}: the live table is the build with node limit {limit}")
        run.log.info(f"slot {slot}: swap requested in clock {request}, outcome {outcome_text(code)}, "
                     f"ENG_BR_STATUS 0x{status:x}, table read by clock {now_clock()}")
        assert code == OK, f"slot {slot} ended {outcome_text(code)}"
        assert not saturated
        assert now_clock() < request + SLOT_FULL, "the table read overran the next slot"
        wrong = np.argwhere(live != expected)
        assert len(wrong) == 0, (f"slot {slot}: live table differs from the build of the committed "
                                 f"coefficients at {len(wrong)} entries, first {wrong[0]}")
        assert status & C_VALID and status & COMPARE_PENDING
    strobes = [c for c, b in run.monitor.strobes if b == 0]
    run.log.info(f"strobes of branch 0 in clocks {strobes}")
    assert len(strobes) >= 3
    watch.stop()
    await engine.control(0, False)
    run.stop()


async def reset_check(run, first_read, label):
    """Read first_read in the first clock after the release has propagated, then the engine reset values."""
    dut = run.dut
    apb = run.apb
    address, expected = first_read
    await FallingEdge(dut.clk)
    data, error, waits = await apb.transfer(address, False, drive_now=True)
    run.log.info(f"{label}: read 0x{address:x} in the first clock after reset: 0x{data:x}, {waits} wait states")
    assert not error and data == expected, f"{label}: first read 0x{data:x}, PSLVERR {error}, expected 0x{expected:x}"
    assert waits == 4, f"{label}: first read took {waits} wait states"
    engine = run.engine
    assert await engine.get("ENG_SLOT_LEN") == 147456
    assert await engine.get("ENG_SETTLE") == 1843
    for branch in range(BRANCHES):
        assert await engine.get_branch(branch, "ENG_BR_CTRL") == 0x10
        assert await engine.status(branch) == 0
        assert await engine.outcome(branch) == (0, 0)
        assert not await engine.engine_own(branch)


async def hard_reset(run):
    dut = run.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    run.apb.idle()
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # The release takes two synchronizer stages
    await FallingEdge(dut.clk)


@cocotb.test()
async def hard_reset_in_slot(dut):
    """rst_n in mid-capture, then an APB read in the first clock after the release."""
    run = await adapting(dut, [0], SLOT_REFUSAL)
    strobe = await run.next_strobe(0)
    await run.wait_until(strobe + MID_CAPTURE)
    await hard_reset(run)
    await reset_check(run, (run.engine.branch_reg(0, "ENG_BR_CTRL"), value("SDF_ENG_BR_CTRL_RESET")), "reset in slot")
    strobes = len(run.monitor.strobes)
    await ClockCycles(dut.clk, 4 * SLOT_REFUSAL)
    assert len(run.monitor.strobes) == strobes, "a strobe after reset without an enabled branch"
    run.stop()


@cocotb.test()
async def hard_reset_in_swap(dut):
    """rst_n in the middle of the slot-end swap, then an APB read in the first clock after the release."""
    run = await adapting(dut, [], SLOT_FULL)
    engine = run.engine
    watch = IrqWatch(run, 0)
    await watch.start()
    await engine.control(0, True)
    request = await watch.next_swap(FIRST_SWAP_TIMEOUT)

    # Catch the next slot-end swap while it copies
    await run.wait_until(request + SLOT_FULL + 8)
    status = await engine.bank_status(0)
    busy = status & value("SDF_BR_STATUS_SWAP_BUSY_MASK")
    run.log.info(f"BR_STATUS 0x{status:x} in clock {now_clock()}, next swap expected from clock {request + SLOT_FULL}")
    assert busy, "no swap pending one slot after the first swap"
    await hard_reset(run)
    expected = value("SDF_BR_STATUS_BYPASS_MASK") | value("SDF_BR_STATUS_GAIN_UNITY_MASK")
    await reset_check(run, (branch_address(0, "SDF_BR_STATUS"), expected), "reset in swap")
    watch.stop()
    run.stop()


@cocotb.test()
async def soft_reset_in_slot(dut):
    """SOFT_RESET in mid-capture refuses the slot as tripped, and an access right after the release is served."""
    run = await adapting(dut, [0, 1], SLOT_REFUSAL)
    engine = run.engine
    await run.next_strobe(1)
    before = await snapshot(run, 0, 8)
    _, count = await engine.outcome(0)
    strobe = await run.next_strobe(0)
    await run.wait_until(strobe + MID_CAPTURE - 4)
    await engine.write(branch_address(0, "SDF_BR_CTRL"), 1)
    await run.next_strobe(1)
    await engine.control(0, False)
    await engine.write(branch_address(0, "SDF_BR_CTRL"), 0)
    data, error, waits = await run.apb.transfer(engine.branch_reg(0, "ENG_BR_OUTCOME"), False, drive_now=True)
    code, seen = data & 0xF, data >> 16
    run.log.info(f"soft reset in slot: outcome {outcome_text(code)} read in the clock after the release")
    assert not error and waits == 4
    assert code == TRIPPED and seen == count + 1, f"outcome {outcome_text(code)} after a soft reset in the slot"
    after = await snapshot(run, 0, 8)
    check_unchanged(before, after, "soft reset in slot")
    run.stop()


@cocotb.test()
async def soft_reset_in_swap(dut):
    """SOFT_RESET during the slot-end swap lets the swap complete, and an access right after the release is served.

    Branch 1 opens the grid and then takes every other slot, so the slot after the swap is not on the
    branch in soft reset.
    """
    run = await adapting(dut, [], SLOT_FULL)
    engine = run.engine
    watch = IrqWatch(run, 0)
    await watch.start()
    await engine.control(1, True)
    await engine.control(0, True)
    request = await watch.next_swap(FIRST_SWAP_TIMEOUT)
    active = await engine.active_bank(0)

    # Set SOFT_RESET so that it takes effect 20 clocks into the next swap of branch 0
    await run.wait_until(request + 2 * SLOT_FULL + 20 - 4)
    await engine.write(branch_address(0, "SDF_BR_CTRL"), 1)
    await engine.control(0, False)
    await ClockCycles(dut.clk, 2 * SWAP_CLOCKS)
    await engine.write(branch_address(0, "SDF_BR_CTRL"), 0)
    data, error, waits = await run.apb.transfer(branch_address(0, "SDF_BR_STATUS"), False, drive_now=True)
    flipped = (data & value("SDF_BR_STATUS_ACTIVE_BANK_MASK")) >> value("SDF_BR_STATUS_ACTIVE_BANK_SHIFT")
    run.log.info(f"soft reset in swap: BR_STATUS 0x{data:x} in the clock after the release")
    assert not error and waits == 4
    assert not data & value("SDF_BR_STATUS_SWAP_BUSY_MASK"), "swap still busy"
    assert flipped != active, "the swap pending at the soft reset did not complete"
    watch.stop()
    run.stop()


@cocotb.test()
async def retune_while_adapting(dut):
    """A carrier retuned and another disabled on branch 2 leave the adaptation of branches 0 and 1 unchanged."""
    records = []
    for apply in (False, True):
        run = await adapting(dut, [1, 0], SLOT_FULL, carrier_branches=(0, 1, 2), first=not apply)
        engine = run.engine
        strobe = await run.next_strobe(0)

        # Retune carrier 1 and disable carrier 3 of branch 2, or rewrite their values
        await run.wait_until(strobe + SLOT_FULL // 2)
        group = CARRIERS[1].group
        frequency = nco_word((RETUNE_MHZ if apply else CARRIERS[1].offset_mhz) * 1e6)
        await engine.write(value("SDF_CARRIER_BASE", group, 2, 1) + value("SDF_CAR_FREQ"), frequency)
        group = CARRIERS[3].group
        await engine.write(value("SDF_CARRIER_BASE", group, 2, 3) + value("SDF_CAR_CTRL"), 0 if apply else 1)
        await run.wait_until(strobe + 2 * SLOT_FULL + 1024)
        record = {}
        for branch in (0, 1):
            record[branch] = (await engine.outcome(branch), await engine.read_coefs(branch, 8),
                              run.dac(branch))
        run.log.info(f"{'retuned' if apply else 'reference'} run: outcomes "
                     f"{[record[b][0] for b in (0, 1)]}")
        records.append(record)
        run.stop()
        if not apply:
            assert record[0][0] == (OK, 1) and record[1][0] == (OK, 2), (
                f"reference outcomes {record[0][0]}, {record[1][0]}")
    for branch in (0, 1):
        assert records[1][branch][0] == records[0][branch][0], f"branch {branch}: outcomes differ"
        assert records[1][branch][1] == records[0][branch][1], f"branch {branch}: coefficients differ"
        clocks = [records[k][branch][2][0] for k in range(2)]
        samples = [records[k][branch][2][1] for k in range(2)]
        assert np.array_equal(clocks[0], clocks[1]) and np.array_equal(samples[0], samples[1]), (
            f"branch {branch}: DAC output differs from the reference run")


async def refusal_after_swap(dut, gain):
    """Swap one engine table in, then refuse the next capture through the observation gain.

    Returns the outcome and the bank, engine status and flags of the branch after that slot.
    """
    run = await adapting(dut, [], SLOT_FULL, settle=SETTLE_LONG)
    engine = run.engine
    watch = IrqWatch(run, 0)
    await watch.start()
    await engine.control(0, True)
    request = await watch.next_swap(FIRST_SWAP_TIMEOUT)
    run.loop.gain[0] = gain
    run.log.info(f"first table swapped in from clock {request}, observation gain now {gain}")
    status = await engine.status(0)
    assert status & COMPARE_PENDING and status & C_VALID, f"ENG_BR_STATUS 0x{status:x} after the first swap"

    # Let the next slot refuse its capture, stop, and read the state
    code, _ = await run.wait_outcome(0, 1, timeout=2 * SLOT_FULL)
    await engine.control(0, False)
    await ClockCycles(dut.clk, 4 * SWAP_CLOCKS)
    result = {
        "code": code,
        "status": await engine.status(0),
        "bank": await engine.bank_status(0),
        "coefficients": await engine.read_coefs(0, 8),
        "rises": len(watch.rises),
    }
    run.log.info(f"second slot ended {outcome_text(code)}, ENG_BR_STATUS 0x{result['status']:x}, "
                 f"BR_STATUS 0x{result['bank']:x}, {result['rises']} swaps or rollbacks seen")
    watch.stop()
    run.stop()
    return result


@cocotb.test()
async def clip_after_swap_rolls_back(dut):
    """A clipped capture while the new table's comparison is pending rolls the branch back to bypass."""
    result = await refusal_after_swap(dut, 8)
    identity = [FP32_ONE if index == 0 else 0 for index in range(16)]
    assert result["code"] == CLIPPED, f"second slot ended {outcome_text(result['code'])}"
    assert result["rises"] == 2, "no rollback after the clipped capture"
    assert result["bank"] & value("SDF_BR_STATUS_BYPASS_MASK"), "the rollback did not return to bypass"
    assert result["status"] & (C_VALID | PREV_VALID | COMPARE_PENDING) == C_VALID, (
        f"ENG_BR_STATUS 0x{result['status']:x} after the rollback")
    assert result["coefficients"] == identity, "current coefficients are not the ones before the swap"


@cocotb.test()
async def silent_after_swap_keeps_pending(dut):
    """A silent capture in the same place leaves the comparison pending and rolls nothing back."""
    result = await refusal_after_swap(dut, 0)
    assert result["code"] == LOW_POWER, f"second slot ended {outcome_text(result['code'])}"
    assert result["rises"] == 1, "a rollback after a silent capture"
    assert not result["bank"] & value("SDF_BR_STATUS_BYPASS_MASK"), "the branch returned to bypass"
    assert result["status"] & COMPARE_PENDING, f"ENG_BR_STATUS 0x{result['status']:x}: comparison no longer pending"
