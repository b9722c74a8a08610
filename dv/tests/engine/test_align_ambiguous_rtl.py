"""Alignment on carriers whose fringes lie close to the peak, on the unit against the true delay"""

from pathlib import Path

import pytest
import cocotb

from align_bench import Bench
from align_channel import Channel, capture, refusable_plan, tolerance_failures
from model import engine

SETTINGS = engine.Settings(lag_first=0, lag_blocks=4)
LENGTH = 2176

# True delays across the range, and 40.25 where the integer search alone picked lag 44 on the -100 and +100 MHz pair
DELAYS = (9.6, 14.25, 19.875, 24.5, 29.125, 33.7, 38.375, 40.25, 43.0, 47.8, 52.55, 56.3, 60.875)


def cases(delays):
    return [(f"delay {delay:.3f}", Channel(delay=delay, gain=0.5 + 0.05 * index, phase=-3.0 + 0.47 * index,
                                           branch=index % 4), index + 1)
            for index, delay in enumerate(delays)]


async def found_or_refused(dut, plan, delays):
    """Align each delay and return the results that differ from the model and the delays accepted off."""
    bench = Bench(dut)
    await bench.reset()
    mismatches = []
    misses = []
    refusals = 0
    for label, channel, seed in cases(delays):
        label = f"{plan}, {label}"
        data = capture(LENGTH, channel, seed, plan, SETTINGS, noise_seed=seed + 500)
        expected = engine.align(data.x, data.y, SETTINGS)
        outcome, _, seen, found = await bench.align_against_model(label, SETTINGS, data.x, data.y, expected,
                                                                  mismatches)

        # Accept a delay within the tolerances or a refusal as ambiguous
        if outcome == engine.OUTCOME_OK:
            summary, failures = tolerance_failures(found, data.delay, data.gain, expected.correlation,
                                                   expected.x_energy, data.centroid, plan)
            misses += [f"{label}: {failure}" for failure in failures]
        elif outcome == engine.OUTCOME_ALIGN_WEAK and seen["ambiguous"]:
            summary = f"refused as ambiguous, delay {found.delay_eighths / 8:.3f} against {data.delay:.4f}"
            refusals += 1
        else:
            summary = f"delay {found.delay_eighths / 8:.3f} against {data.delay:.4f}"
            misses.append(f"{label}: outcome {engine.OUTCOME_NAMES.get(outcome)}, {summary}")
        dut._log.info("%s: %s, %s", label, engine.OUTCOME_NAMES.get(outcome), summary)

    dut._log.info("%s: %d delays, %d refused as ambiguous", plan, len(delays), refusals)
    return mismatches, misses


async def run_plan(dut, plan):
    assert refusable_plan(plan), f"{plan} does not fail the side-peak condition alone"
    mismatches, misses = await found_or_refused(dut, plan, DELAYS)
    assert not mismatches, f"{len(mismatches)} results differ from the model: {mismatches}"
    assert not misses, f"{len(misses)} misses: {misses}"


@cocotb.test()
async def pair20(dut):
    """Two 20 MHz carriers at -100 and +100 MHz, found within the tolerances or refused as ambiguous."""
    await run_plan(dut, "pair20")


@cocotb.test()
async def pair138(dut):
    """Two 20 MHz carriers at -138.24 and +138.24 MHz, found within the tolerances or refused as ambiguous."""
    await run_plan(dut, "pair138")


@cocotb.test()
async def far20(dut):
    """Two 20 MHz carriers at -200 and +200 MHz, found within the tolerances or refused as ambiguous."""
    await run_plan(dut, "far20")


@cocotb.test()
async def pair138_fringe(dut):
    """A delay of 12.08 on the -138.24 and +138.24 MHz pair, whose envelope lag is two samples high, is refused."""
    bench = Bench(dut)
    await bench.reset()
    mismatches = []
    data = capture(LENGTH, Channel(delay=12.08, gain=0.6, phase=-0.3, branch=2), 7, "pair138", SETTINGS,
                   noise_seed=706)
    expected = engine.align(data.x, data.y, SETTINGS)
    outcome, _, seen, found = await bench.align_against_model("pair138, delay 12.080", SETTINGS, data.x, data.y,
                                                              expected, mismatches)
    error = found.delay_eighths / 8 - data.delay
    dut._log.info("pair138, delay 12.080: %s, envelope lag %d, delay error %+.4f",
                  engine.OUTCOME_NAMES.get(outcome), expected.envelope_lag, error)
    assert not mismatches, f"result differs from the model: {mismatches}"
    assert outcome == engine.OUTCOME_ALIGN_WEAK and seen["ambiguous"], f"delay {error:+.4f} off and not refused"


@pytest.mark.parametrize("plan", ("pair20", "pair138", "far20", "pair138_fringe"))
def test_align_ambiguous_rtl(plan):
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_align_tb", "test_align_ambiguous_rtl", here, filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_align_tb.sv",), build_name="align-plans", testcase=plan)
