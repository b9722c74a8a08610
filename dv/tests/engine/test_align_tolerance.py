"""Alignment tolerances of the reference model on PA-model captures"""

from pathlib import Path

import numpy as np
import pytest

from align_channel import (SHORT_WINDOW_TOLERANCE, Channel, capture, condition_failures, delayed, found_from_model,
                           narrow_plan, plan_bandwidth, refusable_plan, squared_correlation, tolerance_failures)
from model import engine

ROOT = Path(__file__).resolve().parents[3]
FRACTIONS = (0, 1 / 8, 2 / 8, 3 / 8, 4 / 8, 5 / 8, 6 / 8, 7 / 8, 0.3, 0.55)
WHOLE_DELAYS = (12, 30, 51)
PLANS = ("single", "offset", "composite")

# Capture length that gives the window of 2,048 samples at lags 0 to 63
LENGTH = 2176
WINDOW = 2048

NEXT_EIGHTH = pytest.mark.xfail(strict=True, raises=AssertionError, reason="on one 100 MHz carrier, the narrowest signal the tolerances "
                                "allow, the search can pick the next eighth, 1/8 sample plus the channel's 0.0009 off")
FRACTION_MISSES = {("offset", 12, 0.875)}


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
    unmet = condition_failures(data, plan, settings)
    assert not unmet, f"case outside the conditions of the tolerances: {', '.join(unmet)}"
    result = engine.align(data.x, data.y, settings)
    assert result.outcome == engine.OUTCOME_OK, f"outcome {engine.OUTCOME_NAMES[result.outcome]}"
    summary, failures = tolerance_failures(found_from_model(result), data.delay, data.gain,
                                           result.correlation, result.x_energy, data.centroid, plan)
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
    pytest.param(plan, whole, fraction, marks=[NEXT_EIGHTH] if (plan, whole, fraction) in FRACTION_MISSES else [],
                 id=f"{plan}-{whole}-{fraction:.3f}")
    for plan in PLANS for whole in WHOLE_DELAYS for fraction in FRACTIONS])
def test_fractional_delay(plan, whole, fraction):
    """Delay, gain and inverse gain within the tolerances over a grid of fractions."""
    seed = WHOLE_DELAYS.index(whole) + 1
    channel = Channel(delay=whole + fraction, gain=0.7, phase=1.1, branch=seed)
    check_model(capture(LENGTH, channel, seed, plan, noise_seed=seed + int(8 * fraction)), plan)


@pytest.mark.parametrize("whole", WHOLE_DELAYS)
def test_just_above_half(whole):
    """A fraction of 0.502 on one 100 MHz carrier is found on the lower lag, within the wider limits."""
    seed = WHOLE_DELAYS.index(whole) + 1
    channel = Channel(delay=whole + 0.502, gain=0.7, phase=1.1, branch=seed)
    check_model(capture(LENGTH, channel, seed, "single", noise_seed=seed + 4), "single")


GAIN_CASES = [(0.04, -3.1, 20.3, 0), (0.05, 2.9, 37.75, 1), (0.3, -1.6, 44.55, 2), (0.7, 0.0, 25.5, 3),
              (1.0, 0.8, 33.125, 0), (1.2, -0.4, 18.875, 1), (1.4, 3.14, 40.8, 2), (1.4, -2.2, 29.625, 3)]


@pytest.mark.parametrize("plan,gain,phase,delay,branch", [
    (plan, *entry) for plan in PLANS for entry in GAIN_CASES])
def test_gain_and_phase(plan, gain, phase, delay, branch):
    """Gains from 0.04 to 1.4 and phases around the circle, each with its own PA."""
    check_model(capture(LENGTH, Channel(delay=delay, gain=gain, phase=phase, branch=branch), 4, plan,
                        noise_seed=int(100 * gain)), plan)


@pytest.mark.parametrize("length", [2176, 8192])
@pytest.mark.parametrize("plan", PLANS)
def test_capture_length(plan, length):
    """The shortest capture with a full window and the longest, at the lag range of the reset value."""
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


@pytest.mark.parametrize("delay", [17.0, 18.25, 28.75, 30.0])
def test_next_to_edge(delay):
    """Delays one and two lags inside each edge are accepted, and those two inside meet the tolerances."""
    settings = engine.Settings(lag_first=16, lag_blocks=1)
    data = capture(2112, Channel(delay=delay), 6, "composite", settings)
    if delay in (18.25, 28.75):
        check_model(data, "composite", settings)
        return
    result = engine.align(data.x, data.y, settings)
    print(f"delay {delay}: outcome {engine.OUTCOME_NAMES[result.outcome]}, lag {result.lag}")
    assert result.outcome == engine.OUTCOME_OK
    assert result.lag == int(delay)


@pytest.mark.parametrize("scale,outcome", [(1.03, engine.OUTCOME_ALIGN_WEAK), (0.97, engine.OUTCOME_OK)])
@pytest.mark.parametrize("plan", PLANS)
def test_quality_threshold(plan, scale, outcome):
    """ENG_QUALITY just above the squared correlation refuses, just below accepts."""
    data = capture(LENGTH, Channel(delay=30.0, snr_db=3.0), 7, plan)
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
    data = capture(LENGTH, Channel(delay=30.0, snr_db=snr_db), 8, "composite")
    expected = 1 / (1 + 10 ** (-snr_db / 10))
    result = engine.align(data.x, data.y, engine.Settings())
    print(f"SNR {snr_db} dB: squared correlation {squared_correlation(data.x, data.y, 30, WINDOW):.3f} "
          f"(channel {expected:.3f}), {engine.OUTCOME_NAMES[result.outcome]}, lag {result.lag}")
    assert result.lag == 30
    assert result.outcome == outcome


def test_quality_at_fractional_peak():
    """A half-sample delay on the composite passes a quality that its integer lag alone would fail."""
    data = capture(LENGTH, Channel(delay=30.5), 9, "composite")
    lag = 30 if data.delay < 30.5 else 31
    window_x = data.x[3:3 + WINDOW]
    window_y = data.y[3 + lag:3 + lag + WINDOW]
    integer = squared_correlation(data.x, data.y, lag, WINDOW)
    fractional = abs(np.vdot(window_x, delayed(data.y, lag - data.delay)[3 + lag:3 + lag + WINDOW])) ** 2 / (
        np.vdot(window_x, window_x).real * np.vdot(window_y, window_y).real)
    settings = engine.Settings(quality=int(0.95 * fractional * 65536))
    result = engine.align(data.x, data.y, settings)
    print(f"squared correlation {integer:.4f} at lag {lag}, {fractional:.4f} at the true delay "
          f"{data.delay:.4f}, quality {settings.quality / 65536:.4f}: {engine.OUTCOME_NAMES[result.outcome]}, "
          f"lag {result.lag}, phase {result.phase}")
    assert integer < 0.9 * settings.quality / 65536, "the integer lag alone passes the quality"
    assert result.outcome == engine.OUTCOME_OK


@pytest.mark.parametrize("fraction", [0.25, 0.55, 0.875])
@pytest.mark.parametrize("plan", PLANS)
def test_short_window(plan, fraction):
    """A 1,024-sample capture, below the window of the tolerances, is found within 3/16 sample."""
    data = capture(1024, Channel(delay=30 + fraction), 10, plan)
    result = engine.align(data.x, data.y, engine.Settings())
    error = result.delay_eighths / 8 - data.delay
    print(f"window {engine.usable_count(1024, engine.Settings())}, true delay {data.delay:.4f}, "
          f"found {result.delay_eighths / 8:.3f} (error {error:+.4f})")
    assert result.outcome == engine.OUTCOME_OK
    assert abs(error) <= SHORT_WINDOW_TOLERANCE


SPACED_DELAYS = (9.6, 19.875, 29.125, 40.25, 47.8, 56.3, 60.875)


@pytest.mark.parametrize("delay", SPACED_DELAYS)
@pytest.mark.parametrize("plan", ["pair20", "narrow20"])
def test_spaced_and_narrow(plan, delay):
    """Two 20 MHz carriers at -100 and +100 MHz within the tolerances or refused as ambiguous, one alone within
    the narrow limit or refused."""
    seed = SPACED_DELAYS.index(delay) + 1
    data = capture(LENGTH, Channel(delay=delay, gain=0.6, phase=-0.9, branch=seed % 4), seed, plan,
                   noise_seed=seed + 40)
    narrow = narrow_plan(plan)
    refusable = refusable_plan(plan)
    unmet = [failure for failure in condition_failures(data, plan, engine.Settings(), bandwidth=not narrow)
             if not (refusable and failure.startswith("side peak"))]
    assert not unmet, f"case outside the conditions of the tolerances: {', '.join(unmet)}"
    result = engine.align(data.x, data.y, engine.Settings())
    print(f"{plan}, true delay {data.delay:.4f}: {engine.OUTCOME_NAMES[result.outcome]}, envelope lag "
          f"{result.envelope_lag}, lag {result.lag}, phase {result.phase}")
    if (narrow or refusable) and result.outcome == engine.OUTCOME_ALIGN_WEAK and result.ambiguous:
        return
    assert result.outcome == engine.OUTCOME_OK, f"outcome {engine.OUTCOME_NAMES[result.outcome]}"
    summary, failures = tolerance_failures(found_from_model(result), data.delay, data.gain, result.correlation,
                                           result.x_energy, data.centroid, plan, narrow=narrow)
    print(summary)
    assert not failures, ", ".join(failures)


@pytest.mark.parametrize("delay", [9.6, 56.3])
def test_far_pair_found_or_refused(delay):
    """Two 20 MHz carriers at -200 and +200 MHz are found within 1/8 sample or refused as ambiguous."""
    seed = SPACED_DELAYS.index(delay) + 1
    data = capture(LENGTH, Channel(delay=delay, gain=0.6, phase=-0.9, branch=seed % 4), seed, "far20",
                   noise_seed=seed + 40)
    result = engine.align(data.x, data.y, engine.Settings())
    error = result.delay_eighths / 8 - data.delay
    print(f"true delay {data.delay:.4f}: {engine.OUTCOME_NAMES[result.outcome]}, envelope lag {result.envelope_lag}, "
          f"lag {result.lag}, phase {result.phase}, delay error {error:+.4f}")
    assert result.outcome != engine.OUTCOME_OK or abs(error) <= 1 / 8, f"delay {error:+.4f} off and not refused"
    assert result.outcome == engine.OUTCOME_OK or result.ambiguous, "refused, but not as ambiguous"
