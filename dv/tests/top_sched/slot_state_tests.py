# Swaps of other branches and soft resets across the steps of a slot, at the top level

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from corner_tests import CARRIERS, check_unchanged, snapshot
from engine_top import (BRANCHES, CANCELLED, SETTLE, SLOT_FULL, SWAP_CLOCKS, TIMEOUT, TRIPPED, TopRun, now_clock,
                        outcome_text)
from tb.bench import CLOCK_PS
from tests.top_corner.corner_util import branch_address, value

SETTLE_SWEEP = 128
SWAPPING = (2, 3)
SWAP_PERIOD = 80

# A swap written with access clock 1 in clock a is busy to clock a + 68 and flips in a + 69
FLIP = SWAP_CLOCKS + 4

# Clocks of the second slot, counted from its strobe
CANCEL_AFTER = 600
SWEEP_MARGIN = 40

# First swap after the strobe of slot 1, which the monitor reports up to 16 clocks late
SWEEP_START = 24

# LUT entries read back from every term
LUT_ENTRIES = (0, 21, 42, 63)
TERMS = 12


async def adapting_branch_zero(dut, settle=SETTLE, first=True):
    """Reset, carriers on branches 0 and 1, and the engine programmed with identity coefficients on branch 0."""
    run = TopRun(dut)
    await run.start(first=first, carriers=CARRIERS, carrier_branches=(0, 1))
    await run.program(SLOT_FULL, settle=settle, valid=(0,))
    for branch in range(BRANCHES):
        await run.engine.write(branch_address(branch, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
    return run


class Schedule:
    """APB accesses placed in exact clocks, each checked to complete on time."""

    def __init__(self, run):
        self.run = run
        self.apb = run.apb

    async def access(self, clock, address, write, data=0):
        """Transfer with access clock 1 in the given clock; returns (rdata, error).

        The wait starts from a rising edge, because now_clock() counts a falling edge into the
        next clock.
        """
        dut = self.run.dut
        await RisingEdge(dut.clk)
        assert now_clock() < clock, f"access planned for clock {clock} reached in clock {now_clock()}"
        if clock - 1 > now_clock():
            await ClockCycles(dut.clk, clock - 1 - now_clock())
        rdata, error, waits = await self.apb.transfer(address, write, data)
        start = int(self.apb.completed) // CLOCK_PS - waits - 1
        assert start == clock, f"access planned for clock {clock} started in clock {start}"
        return rdata, error


def sweep_plan(start, stop, owned):
    """Swaps of branches 2 and 3 every 40 clocks on average, each followed by a timed status read.

    Even swaps read BR_STATUS in their last busy clock and odd ones in the clock of the flip.
    A refused swap of branch 0 sits in each period where the engine owns that branch.
    """
    actions = []
    base = start
    period = 0
    index = 0
    while base + SWAP_PERIOD + FLIP < stop:
        for offset, branch in zip((0, SWAP_PERIOD // 2), SWAPPING):
            write = base + offset
            flipped = index % 2
            actions.append((write, "swap", branch, index))
            actions.append((write + FLIP - 3 + flipped, "status", branch, index))
            index += 1
        if owned(base + 52):
            actions.append((base + 52, "owned", 0, None))
        period += 1
        base += SWAP_PERIOD + (3 * period) % 8
    return sorted(actions)


async def run_sweep(run, actions):
    """Run the plan and check every access; returns the swap write clocks by branch."""
    schedule = Schedule(run)
    active = {branch: 0 for branch in SWAPPING}
    writes = {}
    busy_mask = value("SDF_BR_STATUS_SWAP_BUSY_MASK")
    bank_mask = value("SDF_BR_STATUS_ACTIVE_BANK_MASK")
    bank_shift = value("SDF_BR_STATUS_ACTIVE_BANK_SHIFT")
    for clock, kind, branch, index in actions:
        if kind == "swap":
            _, error = await schedule.access(clock, branch_address(branch, "SDF_BR_CMD"), True, 1)
            assert not error, f"swap of branch {branch} in clock {clock} refused"
            writes[index] = (clock, branch, active[branch])
            active[branch] ^= 1
        elif kind == "status":
            status, error = await schedule.access(clock, branch_address(branch, "SDF_BR_STATUS"), False)
            write, _, before = writes[index]
            sampled = clock + 2
            busy = bool(status & busy_mask)
            bank = (status & bank_mask) >> bank_shift
            if sampled < write + FLIP:
                assert busy and bank == before, (
                    f"branch {branch}: swap written in clock {write}, BR_STATUS 0x{status:x} in clock {sampled}, "
                    f"expected busy with bank {before} until clock {write + FLIP - 1}")
            else:
                assert not busy and bank == before ^ 1, (
                    f"branch {branch}: swap written in clock {write}, BR_STATUS 0x{status:x} in clock {sampled}, "
                    f"expected bank {before ^ 1} from clock {write + FLIP}")
        else:
            _, error = await schedule.access(clock, branch_address(0, "SDF_BR_CMD"), True, 1)
            assert error, f"swap of the engine-owned branch 0 in clock {clock} not refused"
    return writes


async def slot_record(run, branch):
    """Outcome, readback, coefficients, bank state and sampled LUT entries of one branch."""
    engine = run.engine
    record = {"outcome": await engine.outcome(branch)}
    for name in ("ENG_BR_STATUS", "ENG_BR_DELAY", "ENG_BR_INV_GAIN_RE", "ENG_BR_X_ENERGY_LO",
                 "ENG_BR_E_ENERGY_LO", "ENG_BR_NERR"):
        record[name] = await engine.get_branch(branch, name)
    record["coefficients"] = await engine.read_coefs(branch, 8)
    record["bank"] = await engine.bank_status(branch)
    record["flags"] = await engine.read(branch_address(branch, "SDF_BR_EVT_FLAG"))
    entries = []
    for term in range(TERMS):
        for entry in LUT_ENTRIES:
            for part in range(2):
                entries.append(await engine.read(engine.lut_address(branch, term, entry, part, True)))
    record["lut"] = entries
    return record


def same_dac(first, second, branch, label):
    clocks = [first[0], second[0]]
    samples = [first[1], second[1]]
    length = min(len(clocks[0]), len(clocks[1]))
    assert length > 0, f"{label}: branch {branch} sent no DAC sample"
    assert abs(len(clocks[0]) - len(clocks[1])) <= 64, f"{label}: branch {branch} DAC records of different length"
    assert np.array_equal(clocks[0][:length], clocks[1][:length]), f"{label}: branch {branch} DAC valid clocks differ"
    wrong = np.flatnonzero(samples[0][:2 * length] != samples[1][:2 * length])
    assert len(wrong) == 0, f"{label}: branch {branch} DAC differs at {len(wrong)} samples, first {wrong[0]}"


@cocotb.test()
async def swaps_across_slot(dut):
    """Swaps of branches 2 and 3 in every step of a slot on branch 0 flip 69 clocks after the write,
    a swap of branch 0 is refused while the engine owns it, and the slot ends as without them."""
    records = []
    for sweep in (False, True):
        run = await adapting_branch_zero(dut, settle=SETTLE_SWEEP, first=not sweep)
        await run.engine.control(0, True)
        first = await run.next_strobe(0)
        last = first - 8 + SLOT_FULL
        second = last + SWAP_CLOCKS + 2
        cancel = second + CANCEL_AFTER
        run.log.info(f"{'sweep' if sweep else 'reference'} run: slot 1 strobed in clock {first}, ends in {last}, "
                     f"slot 2 strobes in {second}, ENABLE cleared in {cancel}")
        if sweep:
            def owned(clock):
                return first + 16 <= clock <= last - 24 or last + 24 <= clock <= cancel - 24
            actions = sweep_plan(first + SWEEP_START, cancel - SWEEP_MARGIN, owned)
            writes = await run_sweep(run, actions)
            owned_writes = sum(1 for action in actions if action[1] == "owned")
            run.log.info(f"{len(writes)} swaps of branches 2 and 3 from clock {first + SWEEP_START}, each flipped in the "
                         f"clock {FLIP} after its write, and {owned_writes} swaps of branch 0 refused")
        await run.wait_until(cancel - 1)
        await run.engine.control(0, False)
        await ClockCycles(dut.clk, 256)
        strobes = [(clock - first, branch) for clock, branch in run.monitor.strobes]
        record = {"slot": await slot_record(run, 0), "strobes": strobes,
                  "dac": [run.dac(branch) for branch in range(2)]}
        run.log.info(f"branch 0 outcome {record['slot']['outcome']}, strobes {strobes}")
        records.append(record)
        run.stop()

    # Check both runs
    reference, swept = records
    code, count = reference["slot"]["outcome"]
    assert (code, count) == (CANCELLED, 2), f"reference run ended {outcome_text(code)} after {count} outcomes"
    assert reference["strobes"] == [(0, 0), (second - first, 0)], f"reference strobes {reference['strobes']}"
    assert reference["slot"]["flags"] & value("SDF_EVT_ENG_SWAP_MASK"), "slot 1 of the reference run did not swap"
    for key in reference["slot"]:
        assert swept["slot"][key] == reference["slot"][key], (
            f"branch 0 {key} after the sweep {swept['slot'][key]} against {reference['slot'][key]}")
    assert swept["strobes"] == reference["strobes"], f"strobes {swept['strobes']} against {reference['strobes']}"
    for branch in range(2):
        same_dac(reference["dac"][branch], swept["dac"][branch], branch, "sweep")
    dut._log.info("branch 0 outcomes, readback, coefficients, table and DAC output as in the reference run")


# Soft resets, with the strobe s of each slot: ready at E - 600 of a full slot, alignment
# at s + 2,516 of a 3,072-clock slot, held into the wait for the bank of a 256-clock slot
READY_BEFORE_END = 600
ALIGN_AFTER_STROBE = 2516
SHORT_SLOTS = (3072, 256, 2048)
HOLD_AFTER_BOUNDARY = 20


async def soft_reset(run, level):
    await run.engine.write(branch_address(0, "SDF_BR_CTRL"), int(level), label="BR_CTRL of branch 0")


async def readback(run, branch):
    engine = run.engine
    return {name: await engine.get_branch(branch, name)
            for name in ("ENG_BR_DELAY", "ENG_BR_X_ENERGY_LO", "ENG_BR_NERR")}


async def soft_reset_run(dut, resets, first):
    """Slots of branch 0 with soft resets in the ready step, in alignment and before a slot's start.

    Without resets the run makes the same accesses, so it is the reference for the other branches.
    Returns the DAC output of branches 1 to 3 and, with resets, the outcomes and readback of each slot.
    """
    run = await adapting_branch_zero(dut, first=first)
    engine = run.engine
    before = await snapshot(run, 0, 8)
    await engine.control(0, True)
    results = []

    # Slot 1, reset in its ready step
    strobe = await run.next_strobe(0)
    end = strobe - 8 + SLOT_FULL
    await engine.set("ENG_SLOT_LEN", SHORT_SLOTS[0])
    await run.wait_until(end - READY_BEFORE_END)
    if resets:
        await soft_reset(run, 1)
        run.log.info(f"soft reset of branch 0 in clock {now_clock()}, slot 1 strobed in {strobe}, ends in {end}")
        await ClockCycles(dut.clk, 200)
        await soft_reset(run, 0)
        results.append(("ready", await engine.outcome(0), await readback(run, 0),
                        await snapshot(run, 0, 8)))

    # Slot 2, reset in its alignment and held into slot 3
    strobe = await run.next_strobe(0, timeout=2 * SLOT_FULL)
    end = strobe - 8 + SHORT_SLOTS[0]
    await engine.set("ENG_SLOT_LEN", SHORT_SLOTS[1])
    await run.wait_until(strobe + ALIGN_AFTER_STROBE)
    if resets:
        await soft_reset(run, 1)
        run.log.info(f"soft reset of branch 0 in clock {now_clock()}, slot 2 strobed in {strobe}, ends in {end}")
        await ClockCycles(dut.clk, 200)
        results.append(("alignment", await engine.outcome(0), await readback(run, 0), None))
    await run.wait_until(end + HOLD_AFTER_BOUNDARY)
    if resets:
        await soft_reset(run, 0)
    await engine.set("ENG_SLOT_LEN", SHORT_SLOTS[2])
    await run.wait_until(end + SHORT_SLOTS[1] // 2)
    if resets:
        results.append(("slot start", await engine.outcome(0), await readback(run, 0), None))

    # Slot 4 runs as a short slot, and slot 5 is cancelled after its record is read
    third = (end + 1, end + SHORT_SLOTS[1])
    fourth = await run.next_strobe(0, timeout=2 * SHORT_SLOTS[2])
    await run.wait_until(fourth - 8 + SHORT_SLOTS[2] + 64)
    results.append(("short slot", await engine.outcome(0), await readback(run, 0), await snapshot(run, 0, 8)))
    await engine.control(0, False)
    strobes = [clock for clock, branch in run.monitor.strobes if third[0] <= clock <= third[1]]
    await ClockCycles(dut.clk, 256)
    record = {"before": before, "results": results, "strobes": strobes,
              "dac": {branch: run.dac(branch) for branch in (1, 2, 3)}}
    run.stop()
    return record


@cocotb.test()
async def soft_resets_across_slots(dut):
    """A soft reset of branch 0 in its slot's ready step, in alignment and at a slot's start ends each
    slot as tripped with no swap and no coefficient change, the next slot runs, and the other
    branches' output is bit-identical to a run without the resets."""
    reference = await soft_reset_run(dut, resets=False, first=True)
    seen = await soft_reset_run(dut, resets=True, first=False)

    # Outcomes and readback of every slot
    before = seen["before"]
    expected = {"ready": TRIPPED, "alignment": TRIPPED, "slot start": TRIPPED, "short slot": TIMEOUT}
    for count, (name, (code, recorded), registers, state) in enumerate(seen["results"], start=1):
        dut._log.info(f"{name}: outcome {outcome_text(code)}, count {recorded}, "
                      + ", ".join(f"{key} 0x{word:x}" for key, word in registers.items()))
        assert recorded == count and code == expected[name], (
            f"{name}: outcome {outcome_text(code)} as record {recorded}, expected {outcome_text(expected[name])}")
        if state is not None:
            check_unchanged(before, state, name)
    registers = {name: values for name, _, values, _ in seen["results"]}
    assert registers["ready"]["ENG_BR_NERR"] != 0, "the ready reset came before the solve ended"
    assert registers["alignment"]["ENG_BR_DELAY"] == 0, "the alignment reset came after alignment ended"
    assert registers["slot start"] == {"ENG_BR_DELAY": 0, "ENG_BR_X_ENERGY_LO": 0, "ENG_BR_NERR": 0}
    assert not seen["strobes"], f"the slot that started in soft reset turned the switch in clocks {seen['strobes']}"

    # Other branches against the run without resets
    for branch in (1, 2, 3):
        same_dac(reference["dac"][branch], seen["dac"][branch], branch, "soft resets")
    dut._log.info("branches 1 to 3 sent the same DAC output as in the run without soft resets")
