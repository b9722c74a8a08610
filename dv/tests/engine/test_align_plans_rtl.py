"""Alignment on a narrow carrier and the four-carrier plan, on the unit against the true delay"""

from pathlib import Path

import pytest
import cocotb

from align_bench import Bench, clock_bound
from align_channel import Channel, capture, condition_failures, narrow_plan, tolerance_failures
from model import engine

# Lags 0 to 63, the default range length, with a window of 2,048 samples
SETTINGS = engine.Settings(lag_first=0, lag_blocks=4)
LENGTH = 2176

# True delays across the range, two samples clear of each edge
DELAYS = (9.6, 14.25, 19.875, 24.5, 29.125, 33.7, 38.375, 40.25, 43.0, 47.8, 52.55, 56.3, 60.875)

PLANS = ("narrow20", "composite")


def cases(plan):
    return [(f"{plan}, delay {delay:.3f}", Channel(delay=delay, gain=0.5 + 0.05 * index, phase=-3.0 + 0.47 * index,
                                                     branch=index % 4), index + 1)
            for index, delay in enumerate(DELAYS)]


async def run_plan(dut, plan):
    bench = Bench(dut)
    await bench.reset()
    narrow = narrow_plan(plan)
    mismatches = []
    misses = []
    refusals = 0
    worst = 0.0
    for label, channel, seed in cases(plan):
        data = capture(LENGTH, channel, seed, plan, SETTINGS, noise_seed=seed + 500)
        unmet = condition_failures(data, plan, SETTINGS, bandwidth=not narrow)
        assert not unmet, f"{label}: case outside the conditions of the tolerances: {', '.join(unmet)}"
        expected = engine.align(data.x, data.y, SETTINGS)
        outcome, clocks, seen, found = await bench.align_against_model(label, SETTINGS, data.x, data.y, expected,
                                                                       mismatches)

        # Check the result against the true delay and gain of the channel
        if outcome == engine.OUTCOME_OK:
            summary, failures = tolerance_failures(found, data.delay, data.gain, expected.correlation,
                                                   expected.x_energy, data.centroid, plan, narrow=narrow)
            misses += [f"{label}: {failure}" for failure in failures]
            worst = max(worst, abs(found.delay_eighths / 8 - data.delay))
        elif outcome == engine.OUTCOME_ALIGN_WEAK and narrow and seen["ambiguous"]:
            summary = f"refused, delay {found.delay_eighths / 8:.3f} against {data.delay:.4f}"
            refusals += 1
        else:
            summary = f"delay {found.delay_eighths / 8:.3f} against {data.delay:.4f}"
            misses.append(f"{label}: outcome {engine.OUTCOME_NAMES.get(outcome)}, {summary}")
        bound = clock_bound(SETTINGS, LENGTH)
        if clocks > bound:
            misses.append(f"{label}: {clocks} clocks against the bound {bound}")
        dut._log.info("%s: %s in %d clocks, %s", label, engine.OUTCOME_NAMES.get(outcome), clocks, summary)

    dut._log.info("%s: %d delays, %d refused, largest delay error %.4f", plan, len(DELAYS), refusals, worst)
    assert not mismatches, f"{len(mismatches)} results differ from the model: {mismatches}"
    assert not misses, f"{len(misses)} misses: {misses}"


@cocotb.test()
async def narrow20(dut):
    """One 20 MHz carrier at -70 MHz, within the wider delay limit of narrow plans or refused as ambiguous."""
    await run_plan(dut, "narrow20")


@cocotb.test()
async def composite(dut):
    """The four-carrier plan of 100, 20, 50 and 100 MHz, every delay within the tolerances."""
    await run_plan(dut, "composite")


@pytest.mark.parametrize("plan", PLANS)
def test_align_plans_rtl(plan):
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_align_tb", "test_align_plans_rtl", here, filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_align_tb.sv",), build_name="align-plans", testcase=plan)
