"""Alignment with and without a held lag, on the unit against the true delay"""

from dataclasses import replace
from pathlib import Path

import pytest
import cocotb

from align_bench import Bench, clock_bound
from align_channel import Channel, capture, narrow_plan, tolerance_failures
from model import engine

SETTINGS = engine.Settings(lag_first=0, lag_blocks=4)
LENGTH = 2176

# 9.6 and 56.3 were accepted one fringe off on the -200 and +200 MHz pair, 12.08 on the -138.24 and +138.24 MHz pair
DELAYS = (9.6, 12.08, 56.3)

PLANS = ("pair20", "pair138", "far20", "narrow20", "composite")

# Plans whose fringes are far enough from the peak that a held lag leaves nothing to refuse
NEVER_REFUSED_HELD = ("pair20", "composite")




def judge(label, outcome, seen, found, expected, data, plan):
    """Summary of one alignment and the misses: outside the tolerances, or refused other than as ambiguous."""
    narrow = narrow_plan(plan)
    if outcome == engine.OUTCOME_OK:
        summary, failures = tolerance_failures(found, data.delay, data.gain, expected.correlation,
                                               expected.x_energy, data.centroid, plan, narrow=narrow)
        return summary, [f"{label}: {failure}" for failure in failures], False
    summary = f"delay {found.delay_eighths / 8:.3f} against {data.delay:.4f}"
    if outcome == engine.OUTCOME_ALIGN_WEAK and seen["ambiguous"]:
        return f"refused as ambiguous, {summary}", [], True
    return summary, [f"{label}: outcome {engine.OUTCOME_NAMES.get(outcome)}, {summary}"], False


async def run_plan(dut, plan):
    bench = Bench(dut)
    await bench.reset()
    mismatches = []
    misses = []
    refused = {False: 0, True: 0}
    for index, delay in enumerate(DELAYS):
        seed = index + 1
        channel = Channel(delay=delay, gain=0.55 + 0.08 * index, phase=-2.5 + 1.1 * index, branch=index % 4)
        data = capture(LENGTH, channel, seed, plan, SETTINGS, noise_seed=seed + 900)
        held = int(round(8 * data.delay))

        # Align once from the envelope search and once from the held lag
        for settings in (SETTINGS, replace(SETTINGS, held_delay=held)):
            with_lag = settings.held_delay is not None
            label = f"{plan}, delay {delay:.3f}, " + (f"held delay {held / 8}" if with_lag else "no held delay")
            expected = engine.align(data.x, data.y, settings)
            outcome, clocks, seen, found = await bench.align_against_model(label, settings, data.x, data.y,
                                                                           expected, mismatches,
                                                                           branch=channel.branch)
            summary, failures, ambiguous = judge(label, outcome, seen, found, expected, data, plan)
            misses += failures
            refused[with_lag] += ambiguous
            if clocks > clock_bound(settings, LENGTH):
                misses.append(f"{label}: {clocks} clocks, bound {clock_bound(settings, LENGTH)}")
            dut._log.info("%s: %s, %s, %d clocks", label, engine.OUTCOME_NAMES.get(outcome), summary, clocks)

    dut._log.info("%s: %d delays, %d refused without a held lag and %d with one", plan, len(DELAYS),
                  refused[False], refused[True])
    assert not mismatches, f"{len(mismatches)} results differ from the model: {mismatches}"
    assert not misses, f"{len(misses)} misses: {misses}"
    if plan in NEVER_REFUSED_HELD:
        assert refused[True] == 0, f"{refused[True]} delays refused with the held lag"


for _plan in PLANS:
    def _test(dut, plan=_plan):
        return run_plan(dut, plan)
    _test.__name__ = _test.__qualname__ = _plan
    _test.__doc__ = f"Plan {_plan} at {len(DELAYS)} delays, found within the tolerances or refused as ambiguous."
    globals()[_plan] = cocotb.test()(_test)


@cocotb.test()
async def held_lag_edges(dut):
    """A held delay whose nearest lag is on or beyond an edge ends with the edge outcome and a delay of 8 Dh."""
    bench = Bench(dut)
    await bench.reset()
    data = capture(LENGTH, Channel(delay=29.125, gain=0.7, phase=0.4, branch=1), 3, "composite", SETTINGS,
                   noise_seed=903)
    mismatches = []
    last = SETTINGS.lag_first + 16 * SETTINGS.lag_blocks - 1
    for branch, held in enumerate((8 * SETTINGS.lag_first + 3, 8 * last - 4, 8 * last + 320)):
        settings = replace(SETTINGS, held_delay=held)
        expected = engine.align(data.x, data.y, settings)
        outcome, clocks, seen, _ = await bench.align_against_model(f"held delay {held}", settings, data.x, data.y,
                                                                   expected, mismatches, branch=branch)
        dut._log.info("held delay %d eighths on branch %d: %s, delay %d eighths, %d clocks", held, branch,
                      engine.OUTCOME_NAMES.get(outcome), seen["delay_eighths"], clocks)
        assert outcome == engine.OUTCOME_ALIGN_EDGE, f"held delay {held}: {engine.OUTCOME_NAMES.get(outcome)}"
    assert not mismatches, f"{len(mismatches)} results differ from the model: {mismatches}"


@pytest.mark.parametrize("case", PLANS + ("held_lag_edges",))
def test_align_held_rtl(case):
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_align_tb", "test_align_held_rtl", here, filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_align_tb.sv",), build_name="align-plans", testcase=case)
