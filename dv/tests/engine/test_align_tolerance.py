"""Alignment tolerances of the reference model on PA-model captures"""

from pathlib import Path

import pytest

from align_channel import (RMS_BANDWIDTH_MIN, Channel, capture, found_from_model, plan_bandwidth,
                           squared_correlation, tolerance_failures)
from model import engine

ROOT = Path(__file__).resolve().parents[3]
FRACTIONS = (0, 1 / 8, 2 / 8, 3 / 8, 4 / 8, 5 / 8, 6 / 8, 7 / 8, 0.3, 0.55)
WHOLE_DELAYS = (12, 30, 51)
PLANS = ("single", "offset", "composite")

# Alignment window of 2,048-sample captures at the default lags 0 to 63
WINDOW = engine.usable_count(2048, engine.Settings())

# Cases that miss the delay tolerance
HALF_SAMPLE = pytest.mark.xfail(strict=True, reason="phases reach only D* + 3/8, so a true delay at or just above "
                                "one half that the integer search puts on the lower lag is more than 1/8 sample off")
NEXT_EIGHTH = pytest.mark.xfail(strict=True, reason="on one 100 MHz carrier, the narrowest signal the tolerances "
                                "allow, the search picks the next eighth, 1/8 sample plus the PA's 0.0003 off")
FRACTION_MISSES = {("single", 12, 0.5), ("single", 30, 0.5), ("offset", 30, 0.5), ("composite", 51, 0.5)}
GAIN_MISSES = {("single", 0.05), ("composite", 0.7)}


def specified_taps():
    """Rows of the table "Interpolation taps" in *Adaptation engine*."""
    lines = (ROOT / "doc" / "engine.rst").read_text().splitlines()
    first = next(i for i, line in enumerate(lines) if line.startswith(".. list-table:: Interpolation taps"))
    rows = []
    for line in lines[first + 1:]:
        if line and not line.startswith(" "):
            break
        text = line.strip()
        if text.startswith("* - "):
            rows.append([text[4:]])
        elif text.startswith("- ") and rows:
            rows[-1].append(text[2:])
    taps = []
    for row in rows[1:]:
        assert int(row[0]) == len(taps), f"phase {row[0]} out of order"
        taps.append(tuple(int(value) for value in row[1:]))
    return tuple(taps)


def check_model(data, plan, settings=None):
    settings = settings or engine.Settings()
    print(f"{data.channel}, plan {plan} of RMS bandwidth {plan_bandwidth(plan) / 1e6:.1f} MHz "
          f"({data.bandwidth / 1e6:.1f} MHz in the window), centroid {data.centroid:+.4f}, "
          f"receiver delay {data.receiver_delay:.4f}, {data.clipped} samples clipped")
    assert plan_bandwidth(plan) >= RMS_BANDWIDTH_MIN, "plan narrower than the tolerances assume"
    result = engine.align(data.x, data.y, settings)
    assert result.outcome == engine.OUTCOME_OK, f"outcome {engine.OUTCOME_NAMES[result.outcome]}"
    summary, failures = tolerance_failures(found_from_model(result), data.delay, data.gain,
                                           result.correlation, result.x_energy, data.centroid)
    print(f"lag {result.lag}, phase {result.phase}: {summary}")
    assert not failures, ", ".join(failures)


def test_taps_match_specification():
    """The model's interpolation taps are the specification's table."""
    taps = specified_taps()
    print(f"{len(taps)} phases of {len(taps[0])} taps read from the specification")
    assert taps == engine.INTERPOLATION_TAPS


def test_taps_properties():
    """Every phase sums to 32768, phase 4 is the identity, and yf fits 17 bits."""
    for phase, row in enumerate(engine.INTERPOLATION_TAPS):
        print(f"phase {phase}: sum {sum(row)}, absolute sum {sum(abs(tap) for tap in row) / 32768:.4f}")
        assert sum(row) == 32768
        assert sum(abs(tap) for tap in row) < 1.71 * 32768
    assert engine.INTERPOLATION_TAPS[4] == (0, 0, 0, 32768, 0, 0, 0, 0)


@pytest.mark.parametrize("plan,whole,fraction", [
    pytest.param(plan, whole, fraction, marks=[HALF_SAMPLE] if (plan, whole, fraction) in FRACTION_MISSES else [])
    for plan in PLANS for whole in WHOLE_DELAYS for fraction in FRACTIONS])
def test_fractional_delay(plan, whole, fraction):
    """Delay, gain and inverse gain within the tolerances over a grid of fractions."""
    seed = WHOLE_DELAYS.index(whole) + 1
    channel = Channel(delay=whole + fraction, gain=0.7, phase=1.1, branch=seed)
    check_model(capture(2048, channel, seed, plan, noise_seed=seed + int(8 * fraction)), plan)


@HALF_SAMPLE
@pytest.mark.parametrize("whole", WHOLE_DELAYS)
def test_just_above_half(whole):
    """A fraction of 0.502 on one 100 MHz carrier, which the integer search puts on the lower lag."""
    seed = WHOLE_DELAYS.index(whole) + 1
    channel = Channel(delay=whole + 0.502, gain=0.7, phase=1.1, branch=seed)
    check_model(capture(2048, channel, seed, "single", noise_seed=seed + 4), "single")


GAIN_CASES = [(0.02, -3.1, 20.3, 0), (0.05, 2.9, 37.75, 1), (0.3, -1.6, 44.55, 2), (0.7, 0.0, 25.5, 3),
              (1.0, 0.8, 33.125, 0), (1.2, -0.4, 18.875, 1), (1.4, 3.14, 40.8, 2), (1.4, -2.2, 29.625, 3)]


def gain_mark(plan, gain, delay):
    if (plan, gain) not in GAIN_MISSES:
        return []
    return [HALF_SAMPLE] if delay % 1 == 0.5 else [NEXT_EIGHTH]


@pytest.mark.parametrize("plan,gain,phase,delay,branch", [
    pytest.param(plan, gain, phase, delay, branch, marks=gain_mark(plan, gain, delay))
    for plan in PLANS for gain, phase, delay, branch in GAIN_CASES])
def test_gain_and_phase(plan, gain, phase, delay, branch):
    """Gains from 0.02 to 1.4 and phases around the circle, each with its own PA."""
    check_model(capture(2048, Channel(delay=delay, gain=gain, phase=phase, branch=branch), 4, plan,
                        noise_seed=int(100 * gain)), plan)


@pytest.mark.parametrize("length", [1024, 8192])
@pytest.mark.parametrize("plan", PLANS)
def test_capture_length(plan, length):
    """Short and full captures at the lag range of the reset value."""
    settings = engine.Settings(lag_first=48, lag_blocks=4)
    data = capture(length, Channel(delay=70.55, gain=0.8, phase=-0.7), 5, plan, settings)
    check_model(data, plan, settings)


@pytest.mark.parametrize("plan,delay,edge", [("composite", 16.0, 16), ("composite", 31.0, 31), ("single", 13.0, 16),
                                             ("single", 34.5, 31)])
def test_edge_refusal(plan, delay, edge):
    """A peak on the first or last lag, also from a delay outside the range, ends with the edge outcome."""
    settings = engine.Settings(lag_first=16, lag_blocks=1)
    data = capture(2048, Channel(delay=delay), 6, plan, settings)
    result = engine.align(data.x, data.y, settings)
    print(f"delay {delay}: outcome {engine.OUTCOME_NAMES[result.outcome]}, lag {result.lag}")
    assert result.outcome == engine.OUTCOME_ALIGN_EDGE
    assert result.lag == edge


@pytest.mark.parametrize("delay", [17.0, 30.0])
def test_next_to_edge(delay):
    """A delay one lag inside each edge is accepted."""
    settings = engine.Settings(lag_first=16, lag_blocks=1)
    check_model(capture(2048, Channel(delay=delay), 6, "composite", settings), "composite", settings)


@pytest.mark.parametrize("scale,outcome", [(1.03, engine.OUTCOME_ALIGN_WEAK), (0.97, engine.OUTCOME_OK)])
@pytest.mark.parametrize("plan", PLANS)
def test_quality_threshold(plan, scale, outcome):
    """ENG_QUALITY just above the squared correlation refuses, just below accepts."""
    data = capture(2048, Channel(delay=30.0, snr_db=3.0), 7, plan)
    rho = squared_correlation(data.x, data.y, 30, WINDOW)
    settings = engine.Settings(quality=int(scale * rho * 65536))
    result = engine.align(data.x, data.y, settings)
    print(f"squared correlation {rho:.4f}, quality {settings.quality / 65536:.4f}: "
          f"{engine.OUTCOME_NAMES[result.outcome]}, lag {result.lag}")
    assert result.lag == 30
    assert result.outcome == outcome


@pytest.mark.parametrize("snr_db,outcome", [(-3.0, engine.OUTCOME_ALIGN_WEAK), (3.0, engine.OUTCOME_OK)])
def test_weak_channel(snr_db, outcome):
    """At the reset quality of 1/2, a noisy channel of -3 dB SNR is refused and one of 3 dB accepted."""
    data = capture(2048, Channel(delay=30.0, snr_db=snr_db), 8, "composite")
    expected = 1 / (1 + 10 ** (-snr_db / 10))
    result = engine.align(data.x, data.y, engine.Settings())
    print(f"SNR {snr_db} dB: squared correlation {squared_correlation(data.x, data.y, 30, WINDOW):.3f} "
          f"(channel {expected:.3f}), {engine.OUTCOME_NAMES[result.outcome]}, lag {result.lag}")
    assert result.lag == 30
    assert result.outcome == outcome
