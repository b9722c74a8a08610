# Coefficient state and the active table around a slot-end swap

import cocotb
from cocotb.triggers import ClockCycles

from corner_tests import FIRST_SWAP_TIMEOUT, IrqWatch, adapting
from engine_top import OK, SLOT_FULL, now_clock, outcome_text
from tests.top_corner.corner_util import value

CUR = 1 << 4

# The store commits about 44 clocks after the swap request and the bank flips after 65
PROBE = 46


@cocotb.test()
async def coefficients_follow_table(dut):
    """Reads between the store's commit and the bank's flip never pair new coefficients with the old table."""
    run = await adapting(dut, [], SLOT_FULL)
    engine = run.engine
    watch = IrqWatch(run, 0)
    await watch.start()
    await engine.control(0, True)
    first = await watch.next_swap(FIRST_SWAP_TIMEOUT)

    # Note the state between the swaps
    await ClockCycles(dut.clk, 4 * 65)
    status_before = await engine.status(0)
    bank_before = await engine.active_bank(0)
    word_before = (await engine.read_coefs(0, 1))[0]
    run.log.info(f"first swap requested in clock {first}: ENG_BR_STATUS 0x{status_before:x}, "
                 f"bank {bank_before}, coefficient 0 0x{word_before:08x}")

    # Read the status, a coefficient and the bank between the next commit and its flip
    request = first + SLOT_FULL
    await run.wait_until(request + PROBE)
    status_mid = await engine.status(0)
    word_mid = (await engine.read_coefs(0, 1))[0]
    done_mid = now_clock()
    bank_mid = await engine.active_bank(0)
    run.log.info(f"from clock {request + PROBE}: ENG_BR_STATUS 0x{status_mid:x}, coefficient 0 "
                 f"0x{word_mid:08x} done in clock {done_mid}, then bank {bank_mid}")

    # Read everything again once the swap has completed
    await run.wait_until(request + 4 * 65)
    code, _ = await engine.outcome(0)
    assert code == OK, f"the second slot ended {outcome_text(code)}, so no swap was requested"
    status_after = await engine.status(0)
    bank_after = await engine.active_bank(0)
    word_after = (await engine.read_coefs(0, 1))[0]
    run.log.info(f"after the swap: ENG_BR_STATUS 0x{status_after:x}, bank {bank_after}, "
                 f"coefficient 0 0x{word_after:08x}")
    assert bank_after != bank_before and (status_after ^ status_before) & CUR, "the second slot did not swap"

    # Check that each read saw one consistent state
    assert status_mid & CUR == status_before & CUR, (
        f"ENG_BR_STATUS showed the new CUR (0x{status_mid:x}) while bank {bank_before} was still active")
    if word_mid == word_after and word_after != word_before:
        assert bank_mid == bank_after, (
            f"coefficient read done in clock {done_mid} returned the new value, "
            f"and the bank read after it still showed the old table")
    assert word_mid == word_after, "a read that waited through the swap returned the old coefficient"
    watch.stop()
    run.stop()
