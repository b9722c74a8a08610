# Faults on one adapting branch leave every other branch bit-identical

import cocotb
import numpy as np

from engine_top import (BRANCHES, CLIPPED, DIVERGING, FP32_INF, OK, SLOT_FULL, TRIPPED, TopRun,
                        carrier_plan, outcome_text)
from tests.top_corner.corner_util import branch_address

CARRIERS = carrier_plan(5 * SLOT_FULL)
FAULTY = 0
ADAPTING = (1, 0)
EXPECTED = {"clip": CLIPPED, "diverge": DIVERGING, "trip": TRIPPED}
runs = {}


async def containment_run(dut, fault, first):
    """Adapt branches 1 and 0 in turn with carriers on every branch, with or without a fault on branch 0.

    Branch 1 opens the grid, so the slots go to branches 1, 0, 1 and 0, and the results are read
    early in the fourth slot.

    Every fault is set up with the same APB accesses as the run without it, so both runs
    keep the same clock timing.
    """
    run = TopRun(dut)
    await run.start(first=first, carriers=CARRIERS)
    await run.program(SLOT_FULL)
    engine = run.engine
    log = run.log

    # Arm the fault: an overdriven observation, an infinite coefficient or a peak limit of 1
    if fault == "clip":
        run.loop.gain[FAULTY] = 8
    await engine.write_coef(FAULTY, 1, 0, FP32_INF if fault == "diverge" else 0)
    for branch in ADAPTING:
        await engine.control(branch, True)
    start = await run.next_strobe(FAULTY)
    await run.wait_until(start + SLOT_FULL // 2)
    await engine.write(branch_address(FAULTY, "SDF_BR_PROT_PEAK_LIMIT"), 1 if fault == "trip" else 0)

    # Read the results early in the next slot of branch 0
    await run.wait_until(start + 2 * SLOT_FULL + 1024)
    record = {"outcome": {}, "coefficients": {}, "dac": {}}
    for branch in ADAPTING:
        record["outcome"][branch] = await engine.outcome(branch)
        record["coefficients"][branch] = await engine.read_coefs(branch, run.max_basis)
    for branch in range(BRANCHES):
        record["dac"][branch] = run.dac(branch)
    log.info(f"{fault or 'fault-free'} run: outcomes {record['outcome']}, "
             f"{len(record['dac'][1][0])} DAC clocks recorded on branch 1")
    run.stop()
    return record


async def compare_fault(dut, fault):
    first = None not in runs
    if first:
        runs[None] = await containment_run(dut, None, True)
        reference = runs[None]
        for branch in ADAPTING:
            code, count = reference["outcome"][branch]
            assert count >= 1, f"fault-free run: branch {branch} recorded no outcome"
            assert code == OK, f"fault-free run: branch {branch} ended {outcome_text(code)}"
    reference = runs[None]
    faulty = await containment_run(dut, fault, not first)

    # The faulty branch is refused with the fault's outcome
    code, _ = faulty["outcome"][FAULTY]
    assert code == EXPECTED[fault], f"{fault}: branch {FAULTY} ended {outcome_text(code)}"

    # Every other branch matches the fault-free run
    for branch in range(BRANCHES):
        if branch == FAULTY:
            continue
        clocks, samples = faulty["dac"][branch]
        reference_clocks, reference_samples = reference["dac"][branch]
        assert len(clocks) > 2 * SLOT_FULL, f"branch {branch}: only {len(clocks)} DAC clocks recorded"
        assert np.array_equal(clocks, reference_clocks), f"{fault}: branch {branch} DAC valid at other clocks"
        differing = np.nonzero(samples != reference_samples)[0]
        assert len(differing) == 0, (f"{fault}: branch {branch} DAC differs in {len(differing)} samples, "
                                     f"first at sample {differing[0]}")
        if branch in ADAPTING:
            assert faulty["outcome"][branch] == reference["outcome"][branch], f"{fault}: branch {branch} outcomes differ"
            assert faulty["coefficients"][branch] == reference["coefficients"][branch], (
                f"{fault}: branch {branch} coefficients differ")
    dut._log.info(f"{fault}: branches other than {FAULTY} bit-identical to the fault-free run")


@cocotb.test()
async def contain_clip(dut):
    """A clipped capture on branch 0."""
    await compare_fault(dut, "clip")


@cocotb.test()
async def contain_diverge(dut):
    """A diverging solve on branch 0, from an infinite coefficient."""
    await compare_fault(dut, "diverge")


@cocotb.test()
async def contain_trip(dut):
    """A PA trip on branch 0 in the middle of its slot."""
    await compare_fault(dut, "trip")
