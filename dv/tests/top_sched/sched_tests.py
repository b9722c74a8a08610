# Slot grants at the top level against the scheduler model

import cocotb
from cocotb.triggers import ClockCycles

from engine_top import BRANCHES, C_VALID, COEF_INVALID, LOW_POWER, SLOT_SHORT, TopRun, now_clock, outcome_text
from model import sched

SLOTS = 64

# A strobe may follow its slot boundary by the scheduler latency and the switch request
STROBE_SPREAD = 128

# Clock of the last slot in which the requests start to clear
# The capture of a slot is refused about 535 clocks after its boundary, and the four writes
# land within 30 clocks, so the last slot is refused like the others and no slot follows it.
STOP_CLOCK = SLOT_SHORT - 80


def observed_slots(strobes, start, slot_len, count):
    """Branch strobed in each slot from the one starting at `start`, None where no strobe came."""
    slots = [None] * count
    for clock, branch in strobes:
        offset = clock - start
        index = (offset + slot_len // 2) // slot_len
        if index < 0 or index >= count:
            continue
        drift = offset - index * slot_len
        assert 0 <= drift < STROBE_SPREAD, (
            f"strobe for branch {branch} in clock {clock} lies {drift} clocks from the grid of slot {index}")
        assert slots[index] is None, f"two strobes in slot {index} (branches {slots[index]} and {branch})"
        slots[index] = branch
    return slots


async def schedule_case(dut, weights, bound, enabled, invalid=()):
    """Compare SLOTS + 1 slots of grants with the model, then the waits, shares and outcome counts.

    Captures of the zero DAC output are refused as low power within the slot, so every slot is
    short. Branches in `invalid` keep their coefficients invalid, so their slots are refused
    before the switch and show no strobe, but still take their place in the sequence.
    """
    run = TopRun(dut)
    await run.start(carriers=None, loop=False)
    engine = run.engine
    log = run.log
    await run.program(SLOT_SHORT, bound=bound, valid=[b for b in range(BRANCHES) if b not in invalid])
    for branch in range(BRANCHES):
        await engine.control(branch, False, weights[branch])

    # Let the first branch alone open the grid, then enable the others within its slot
    first = enabled[0]
    assert first not in invalid
    await engine.control(first, True, weights[first])
    start = await run.next_strobe(first)
    for branch in enabled[1:]:
        await engine.control(branch, True, weights[branch])
    assert now_clock() - start < SLOT_SHORT // 2, "enables took too long to land in slot 0"
    log.info(f"slot 0 strobed in clock {start}, branches {enabled} enabled by clock {now_clock()}")

    # Run SLOTS more slots and stop late in the last one
    await run.wait_until(start + SLOTS * SLOT_SHORT + STOP_CLOCK)
    for branch in enabled:
        await engine.control(branch, False, weights[branch])
    log.info(f"every request cleared by clock {now_clock()}")
    await ClockCycles(dut.clk, 3 * SLOT_SHORT)

    # Compare the grants with the model slot by slot
    mask = sum(1 << b for b in enabled)
    requests = [1 << first] + [mask] * SLOTS
    expected = sched.grant_sequence(weights, bound, requests)
    seen = observed_slots(run.monitor.strobes, start, SLOT_SHORT, SLOTS + 3)
    assert all(branch is None for branch in seen[SLOTS + 1:]), f"strobes after every request was cleared: {seen}"
    seen = seen[:SLOTS + 1]
    strobed = [None if branch in invalid else branch for branch in expected]
    log.info(f"model grants {expected}")
    log.info(f"strobes     {seen}")
    mismatch = [k for k in range(SLOTS + 1) if seen[k] != strobed[k]]
    assert not mismatch, (f"weights {weights}, bound {bound}: slot {mismatch[0]} strobed branch "
                          f"{seen[mismatch[0]]}, model grants {expected[mismatch[0]]} "
                          f"({len(mismatch)} slots differ)")

    # Check the waits and shares of the model's sequence, which the design has matched
    longest = sched.longest_wait(expected, requests)
    assert longest <= max(1, bound), f"a branch waited {longest} slots against a bound of {bound}"
    shares = sched.shares(expected[1:])
    target = sched.expected_shares(weights, enabled, bound)
    log.info(f"longest wait {longest} slots, shares {[round(s, 3) for s in shares]}, "
             f"expected {[round(s, 3) for s in target]}")
    for branch in range(BRANCHES):
        assert abs(shares[branch] - target[branch]) <= 0.05, (
            f"branch {branch} share {shares[branch]:.3f} against {target[branch]:.3f}")

    # Check the slot count and the last branch, with the grid stopped
    status = await engine.get("ENG_SLOT_STATUS")
    busy, last, count = status & 1, (status >> 4) & 3, status >> 16
    log.info(f"ENG_SLOT_STATUS: BUSY {busy}, BRANCH {last}, COUNT {count}")
    assert not busy and count == SLOTS + 1 and last == expected[-1], (
        f"ENG_SLOT_STATUS 0x{status:08x} after {SLOTS + 1} slots ending on branch {expected[-1]}")

    # Check that every granted slot, refused or not, left one outcome record
    for branch in range(BRANCHES):
        code, count = await engine.outcome(branch)
        grants = expected.count(branch)
        log.info(f"branch {branch}: {count} outcomes recorded, last {outcome_text(code)}, {grants} grants")
        assert count == grants, f"branch {branch}: {count} outcomes recorded for {grants} granted slots"
        if branch in invalid:
            assert code == COEF_INVALID, f"branch {branch}: last outcome {outcome_text(code)}"
            assert not await engine.status(branch) & C_VALID
        elif grants:
            assert code == LOW_POWER, f"branch {branch}: last outcome {outcome_text(code)}, not a refused capture"
    run.stop()


@cocotb.test()
async def equal_weights(dut):
    """Four branches of weight 1 at bound 4."""
    await schedule_case(dut, (1, 1, 1, 1), 4, [0, 1, 2, 3])


@cocotb.test()
async def equal_weights_refused(dut):
    """Refused slots of a branch with invalid coefficients take their turn like any other."""
    await schedule_case(dut, (1, 1, 1, 1), 4, [0, 1, 2, 3], invalid=(3,))


@cocotb.test()
async def weights_two_one_one(dut):
    """Weights 2, 1, 1 on three branches at bound 4."""
    await schedule_case(dut, (2, 1, 1, 1), 4, [0, 1, 2])


@cocotb.test()
async def weights_four_two_one_one(dut):
    """Weights 4, 2, 1, 1 at bound 8."""
    await schedule_case(dut, (4, 2, 1, 1), 8, [0, 1, 2, 3])


@cocotb.test()
async def weights_heavy_one(dut):
    """Weights 15, 1, 1, 1 at bound 4, where the bound overrides the weights."""
    await schedule_case(dut, (15, 1, 1, 1), 4, [0, 1, 2, 3])


@cocotb.test()
async def weights_heavy_two(dut):
    """Weights 15, 15, 1, 1 at bound 4."""
    await schedule_case(dut, (15, 15, 1, 1), 4, [0, 1, 2, 3])
