"""Alignment tolerances of the unit on PA-model captures"""

from pathlib import Path

import numpy as np
import pytest
import cocotb

from align_bench import Bench
from align_channel import Channel, capture, condition_failures, delayed, squared_correlation, tolerance_failures
from model import engine

FRACTIONS = (0, 1 / 8, 2 / 8, 3 / 8, 4 / 8, 5 / 8, 6 / 8, 7 / 8, 0.3, 0.55)

# Lags 16 to 31 keep each case to one integer pass and the fractional pass, and 2,112 samples fill the window
SETTINGS = engine.Settings(lag_first=16, lag_blocks=1)
LENGTH = 2112
WINDOW = 2048


def case(label, delay, plan="single", gain=0.7, phase=1.1, branch=3, snr_db=30.0, seed=1, quality=None,
         outcome=engine.OUTCOME_OK, lag=None, tolerances=True):
    return dict(label=label, channel=Channel(delay=delay, gain=gain, phase=phase, branch=branch, snr_db=snr_db),
                plan=plan, seed=seed, quality=quality, outcome=outcome, lag=lag,
                tolerances=tolerances and outcome == engine.OUTCOME_OK)


def group_cases(group):
    if group == "fractions":
        return [case(f"delay {whole + fraction:.3f}", whole + fraction, branch=index, seed=index + 1)
                for index, whole in enumerate((19, 23, 28)) for fraction in (*FRACTIONS, 0.502)]
    if group == "composite":
        return [case(f"composite, delay {23 + fraction:.3f}", 23 + fraction, plan="composite", branch=1, seed=4)
                for fraction in FRACTIONS]
    if group == "gains":
        return [case("gain 0.04 at -3.1 rad", 20.3, "composite", 0.04, -3.1, 0, seed=5),
                case("gain 1.4 at 2.4 rad", 26.875, "composite", 1.4, 2.4, 2, seed=5),
                case("offset carrier, gain 0.3 at -1.6 rad", 24.55, "offset", 0.3, -1.6, 1, seed=6),
                case("offset carrier, gain 1.0 at 0.8 rad", 21.125, "offset", 1.0, 0.8, 3, seed=6)]
    if group == "edges":
        return [case("peak on the first lag", 16.0, "composite", seed=7, outcome=engine.OUTCOME_ALIGN_EDGE, lag=16),
                case("peak on the last lag", 31.0, "composite", seed=7, outcome=engine.OUTCOME_ALIGN_EDGE, lag=31),
                case("delay below the range", 13.0, seed=7, outcome=engine.OUTCOME_ALIGN_EDGE, lag=16),
                case("delay above the range", 34.5, seed=7, outcome=engine.OUTCOME_ALIGN_EDGE, lag=31),
                case("one lag inside the first", 17.0, "composite", seed=7, lag=17, tolerances=False),
                case("one lag inside the last", 30.0, "composite", seed=7, lag=30, tolerances=False),
                case("2.25 lags inside the first", 18.25, "composite", seed=7),
                case("2.25 lags inside the last", 28.75, "composite", seed=7)]
    if group == "weak":
        return [case("quality 3% above the correlation", 23.0, snr_db=3.0, seed=8, quality=1.03,
                     outcome=engine.OUTCOME_ALIGN_WEAK, lag=23),
                case("quality 3% below the correlation", 23.0, snr_db=3.0, seed=8, quality=0.97, lag=23,
                     tolerances=False),
                case("SNR -3 dB at the reset quality", 23.0, "composite", snr_db=-3.0, seed=8,
                     outcome=engine.OUTCOME_ALIGN_WEAK, lag=23),
                case("half-sample delay, quality above its integer lag", 23.5, "composite", seed=9, quality=0.95)]
    raise ValueError(group)


def fractional_correlation(data):
    """Squared normalized correlation of x with y at the true delay, with Ey at the nearest lag."""
    lag = int(round(data.delay))
    x = data.x[3:3 + WINDOW]
    y = data.y[3 + lag:3 + lag + WINDOW]
    shifted = delayed(data.y, lag - data.delay)[3 + lag:3 + lag + WINDOW]
    return abs(np.vdot(x, shifted)) ** 2 / (np.vdot(x, x).real * np.vdot(y, y).real)


def prepare(entry):
    """Capture, settings and model result of one case, with the quality set from the capture."""
    settings = SETTINGS
    data = capture(LENGTH, entry["channel"], entry["seed"], entry["plan"], SETTINGS,
                   noise_seed=entry["seed"] + int(1000 * entry["channel"].delay))
    if entry["quality"] is not None:
        if entry["lag"] is None:
            rho = fractional_correlation(data)
            below = [squared_correlation(data.x, data.y, lag, WINDOW) for lag in (int(data.delay), int(data.delay) + 1)]
            assert max(below) < 0.9 * entry["quality"] * rho, f"{entry['label']}: an integer lag passes the quality"
        else:
            rho = squared_correlation(data.x, data.y, entry["lag"], WINDOW)
        settings = engine.Settings(lag_first=SETTINGS.lag_first, lag_blocks=SETTINGS.lag_blocks,
                                   quality=int(entry["quality"] * rho * 65536))
    if entry["tolerances"]:
        unmet = condition_failures(data, entry["plan"], settings)
        assert not unmet, f"{entry['label']}: case outside the conditions of the tolerances: {', '.join(unmet)}"
    return data, settings, engine.align(data.x, data.y, settings)


async def run_group(dut, group):
    bench = Bench(dut)
    await bench.reset()
    mismatches = []
    misses = []
    for entry in group_cases(group):
        label = entry["label"]
        data, settings, expected = prepare(entry)
        outcome, clocks, seen, found = await bench.align_against_model(label, settings, data.x, data.y, expected,
                                                                       mismatches)

        # Check the outcome and tolerances against the channel
        if outcome != entry["outcome"] or (entry["lag"] is not None and found.lag != entry["lag"]):
            misses.append(f"{label}: outcome {engine.OUTCOME_NAMES.get(outcome)} at lag {found.lag}, "
                          f"expected {engine.OUTCOME_NAMES[entry['outcome']]} at lag {entry['lag']}")
        if entry["tolerances"] and outcome == engine.OUTCOME_OK:
            summary, failures = tolerance_failures(found, data.delay, data.gain, expected.correlation,
                                                   expected.x_energy, data.centroid, entry["plan"])
            misses += [f"{label}: {failure}" for failure in failures]
        else:
            summary = f"delay {seen['delay_eighths'] / 8:.3f}"
        dut._log.info("%s: %s in %d clocks, %s", label, engine.OUTCOME_NAMES.get(outcome), clocks, summary)

    assert not mismatches, f"{len(mismatches)} results differ from the model: {mismatches}"
    assert not misses, f"{len(misses)} tolerance misses: {misses}"


@cocotb.test()
async def fractions(dut):
    """Eighths, 0.3, 0.55 and 0.502 at integer delays of 19, 23 and 28 on one 100 MHz carrier."""
    await run_group(dut, "fractions")


@cocotb.test()
async def composite(dut):
    """Eighths, 0.3 and 0.55 on the four-carrier plan."""
    await run_group(dut, "composite")


@cocotb.test()
async def gains(dut):
    """Gains from 0.04 to 1.4 and phases around the circle."""
    await run_group(dut, "gains")


@cocotb.test()
async def edges(dut):
    """Peaks on and beyond each edge of the range are refused, and delays inside are accepted."""
    await run_group(dut, "edges")


@cocotb.test()
async def weak(dut):
    """ENG_QUALITY around the squared correlation, a channel at -3 dB SNR, and the quality at the fractional peak."""
    await run_group(dut, "weak")


@pytest.mark.parametrize("group", ["fractions", "composite", "gains", "edges", "weak"])
def test_align_tolerance_rtl(group):
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_align_tb", "test_align_tolerance_rtl", here, filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_align_tb.sv",), build_name="align-tolerance", testcase=group)
