"""Held lag register of a branch on the top level"""

import time

import cocotb

from loop_model import CHECK_LAMBDA
from loop_run import BUILD_SLOT, EXPECTED_LAG, LoopTop
from loop_tests import adapt_once, branch_count

BASIS_COUNT = 24
CAPTURE = 2048


@cocotb.test()
async def held_lag_register(dut):
    """ENG_BR_LAG reads back a write, is set by the first accepted slot, and is kept through soft reset."""
    started = time.monotonic()
    branch = branch_count(dut) - 1
    top = LoopTop(dut, branch + 1)
    await top.start()
    top.slot_length = await top.program(basis_count=BASIS_COUNT, capture_length=CAPTURE, lam=CHECK_LAMBDA,
                                        hold=True)
    valid = top.value("ENG_BR_LAG_VALID_MASK")
    eighths_mask = top.value("ENG_BR_LAG_EIGHTHS_MASK")
    control = top.value("BRANCH_BASE", branch) + top.value("BR_CTRL")
    soft_reset = top.value("BR_CTRL_SOFT_RESET_MASK")

    async def held():
        return await top.read_engine_branch(branch, "ENG_BR_LAG")

    # Write and read back
    assert await held() == 0, "ENG_BR_LAG not zero after reset"
    await top.write_engine_branch(branch, "ENG_BR_LAG", valid | 777)
    assert await held() == valid | 777, "written delay not read back"
    await top.write_engine_branch(branch, "ENG_BR_LAG", 0)
    assert await held() == 0, "cleared lag not read back"
    dut._log.info(f"branch {branch}: ENG_BR_LAG written, read back and cleared")

    # Let the first accepted slot set the held delay, then adapt once more from it
    await top.load_identity(branch)
    await top.build(branch, slot_length=BUILD_SLOT)
    failures, _ = await adapt_once(top, branch, BASIS_COUNT)
    assert not failures, "; ".join(failures)

    # A later slot cancelled by the disable can zero ENG_BR_DELAY, so take the accepted slot's delay from the
    # model, which the readback of that slot matched.
    delay = top.last_slot.aligned.delay_eighths
    word = await held()
    dut._log.info(f"branch {branch}: accepted slot at {delay / 8} samples (loop delay {EXPECTED_LAG}), "
                  f"ENG_BR_LAG {word:#07x}")
    assert word == valid | delay, f"ENG_BR_LAG {word:#x} after a slot at {delay} eighths"
    assert abs((word & eighths_mask) / 8 - EXPECTED_LAG) <= 0.25, f"held delay {word & eighths_mask} eighths"
    failures, _ = await adapt_once(top, branch, BASIS_COUNT)
    assert not failures, "; ".join(failures)
    assert await held() == word, "a second accepted slot changed the held delay"
    assert top.last_slot.aligned.held, "the second slot was not checked against a model with the held delay"
    dut._log.info(f"branch {branch}: second slot accepted from the held delay, which it kept")

    # Keep it through soft reset, and clear it with a write to ENG_LAG
    await top.write(control, soft_reset, "BR_CTRL")
    assert await held() == word, "soft reset changed the held delay"
    await top.write(control, 0, "BR_CTRL")
    assert await held() == word, "held delay changed after the release"
    await top.write_engine("ENG_LAG", await top.read_engine("ENG_LAG"))
    assert await held() == word & ~valid, "a write to ENG_LAG left VALID set"
    dut._log.info(f"branch {branch}: held delay kept through soft reset and cleared by ENG_LAG; "
                  f"{top.bench.clock} clocks in {time.monotonic() - started:.0f} s")
