"""Alignment smoke test on PA-model captures against the reference model"""

from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from align_bench import Bench, clock_bound, found_from_unit, unpack_result
from align_channel import SHORT_WINDOW_TOLERANCE, Channel, capture, condition_failures, tolerance_failures
from engine_bench import pa_capture
from model import engine

SMALL = 2048
DEFAULT = 8192
BUILD_BASIS = 24


async def run_channel(bench, label, settings, length, channel, plan, seed, buffer, gap):
    dut = bench.dut
    data = capture(length, channel, seed, plan, settings)
    x, y = data.x, data.y
    expected = engine.align(x, y, settings)
    outcome, clocks, seen = await bench.align(settings, x, y, buffer)
    bound = clock_bound(settings, length)
    dut._log.info("%s: outcome %d in %d clocks (bound %d)", label, outcome, clocks, bound)
    bench.check_result(label, outcome, seen, expected)

    # Check the tolerances against the fitted channel, or the delay alone outside their conditions
    found = found_from_unit(outcome, seen)
    summary, failures = tolerance_failures(found, data.delay, data.gain, expected.correlation, expected.x_energy,
                                           data.centroid, plan)
    unmet = condition_failures(data, plan, settings)
    dut._log.info("%s: %s", label, summary)
    if unmet:
        error = found.delay_eighths / 8 - data.delay
        dut._log.info("%s: outside the conditions of the tolerances (%s), delay error %+.4f against %.4f",
                      label, ", ".join(unmet), error, SHORT_WINDOW_TOLERANCE)
        assert abs(error) <= SHORT_WINDOW_TOLERANCE, f"{label}: delay error {error:+.4f}"
    else:
        assert not failures, f"{label}: {', '.join(failures)}"
    assert clocks <= bound, f"{label}: {clocks} clocks against the bound {bound}"
    assert int(dut.wrong_buffer.value) == 0, f"{label}: read from the other buffer"
    if outcome != engine.OUTCOME_OK:
        return
    usable = engine.usable_count(length, settings)
    stream_x, stream_e, wait = await bench.passes(3, gap, usable)
    want_e = engine.aligned_error(x, y, expected, usable)
    want_x = x[3:3 + usable]
    bad = np.flatnonzero((stream_x != want_x) | (stream_e != want_e))
    dut._log.info("%s: 3 passes of %d samples, first sample %d clocks after the request, %d differ "
                  "from the model", label, usable, wait, len(bad))
    assert len(bad) == 0, f"{label}: first differing samples {bad[:5]}"


@cocotb.test()
async def pa_channels(dut):
    """Integer and fractional delays with gain and phase on PA-model captures, result and stream."""
    bench = Bench(dut)
    await bench.reset()
    cases = [
        ("fraction 0.4", engine.Settings(), Channel(delay=12.4, gain=0.7, phase=1.1), "single", 1, 0, 1),
        ("integer delay", engine.Settings(lag_first=8, lag_blocks=2),
         Channel(delay=20.0, gain=1.3, phase=-2.0), "composite", 2, 1, 5),
        ("fraction 0.75, low gain", engine.Settings(lag_blocks=3),
         Channel(delay=37.75, gain=0.05, phase=2.9), "offset", 3, 0, 16),
    ]
    for label, settings, channel, plan, seed, buffer, gap in cases:
        await run_channel(bench, label, settings, SMALL, channel, plan, seed, buffer, gap)


@cocotb.test()
async def edges(dut):
    """A peak on the first and on the last lag of the range."""
    bench = Bench(dut)
    await bench.reset()
    cases = [("first lag", engine.Settings(lag_first=13, lag_blocks=1), 4, 12.0),
             ("last lag", engine.Settings(lag_first=0, lag_blocks=1), 5, 15.0)]
    for label, settings, seed, delay in cases:
        x, y = pa_capture(SMALL, seed, delay=delay)
        expected = engine.align(x, y, settings)
        outcome, clocks, seen = await bench.align(settings, x, y)
        dut._log.info("%s: outcome %d, lag %d, %d clocks", label, outcome, seen["delay_eighths"] // 8, clocks)
        bench.check_result(label, outcome, seen, expected)
        assert outcome == engine.OUTCOME_ALIGN_EDGE


@cocotb.test()
async def weak(dut):
    """An observation unrelated to the reference, and a quality above what a good capture reaches."""
    bench = Bench(dut)
    await bench.reset()
    rng = np.random.default_rng(6)
    x, _ = pa_capture(SMALL, 6)
    noise = np.round(rng.standard_normal(SMALL) * 3000) + 1j * np.round(rng.standard_normal(SMALL) * 3000)
    settings = engine.Settings()
    expected = engine.align(x, noise, settings)
    outcome, clocks, seen = await bench.align(settings, x, noise)
    dut._log.info("unrelated observation: outcome %d in %d clocks", outcome, clocks)
    bench.check_result("unrelated observation", outcome, seen, expected)
    assert outcome == engine.OUTCOME_ALIGN_WEAK

    _, y = pa_capture(SMALL, 6)
    settings = engine.Settings(quality=0xFFFF)
    expected = engine.align(x, y, settings)
    outcome, clocks, seen = await bench.align(settings, x, y)
    dut._log.info("quality 0xFFFF: outcome %d in %d clocks", outcome, clocks)
    bench.check_result("quality 0xFFFF", outcome, seen, expected)
    assert outcome == engine.OUTCOME_ALIGN_WEAK


@cocotb.test()
async def saturation(dut):
    """Quality 0 on an unrelated observation, so the inverse gain is large and the stream saturates."""
    bench = Bench(dut)
    await bench.reset()
    # Seeds 12 to 17 draw a noise with a side peak next to D*, which is refused as ambiguous
    rng = np.random.default_rng(18)
    x, _ = pa_capture(SMALL, 9)
    noise = np.round(rng.standard_normal(SMALL) * 3000) + 1j * np.round(rng.standard_normal(SMALL) * 3000)
    settings = engine.Settings(quality=0)
    expected = engine.align(x, noise, settings)
    outcome, clocks, seen = await bench.align(settings, x, noise)
    dut._log.info("quality 0: outcome %d in %d clocks, S = %d, gi = %d, gq = %d", outcome, clocks,
                  seen["shift"], seen["gi"], seen["gq"])
    bench.check_result("quality 0", outcome, seen, expected)
    assert outcome == engine.OUTCOME_OK
    usable = engine.usable_count(SMALL, settings)
    stream_x, stream_e, _ = await bench.passes(1, 4, usable)
    want_e = engine.aligned_error(x, noise, expected, usable)
    bad = np.flatnonzero((stream_x != x[3:3 + usable]) | (stream_e != want_e))
    clamped = np.count_nonzero((np.abs(want_e.real) == 131072) | (want_e.real == 131071)
                               | (np.abs(want_e.imag) == 131072) | (want_e.imag == 131071))
    dut._log.info("%d of %d error samples at a limit, %d differ from the model", clamped, usable, len(bad))
    assert clamped > 0, "no sample reached a limit"
    assert len(bad) == 0, f"first differing samples {bad[:5]}"


@cocotb.test()
async def bad_settings(dut):
    """Lag blocks 0 and 9, too few usable samples, basis count 0 and above the build."""
    bench = Bench(dut)
    await bench.reset()
    cases = [
        ("no lag blocks", engine.Settings(lag_blocks=0), SMALL),
        ("nine lag blocks", engine.Settings(lag_blocks=9), SMALL),
        ("511 usable samples", engine.Settings(lag_first=254, lag_blocks=8), 381 + 8 + 511),
        ("no basis terms", engine.Settings(basis_count=0), SMALL),
        ("basis above the build", engine.Settings(basis_count=BUILD_BASIS + 1), SMALL),
    ]
    for label, settings, length in cases:
        await bench.start(settings, length, 0)
        outcome, clocks = await bench.wait_done()
        seen = unpack_result(int(dut.result.value))
        dut._log.info("%s: outcome %d after %d clocks", label, outcome, clocks)
        assert outcome == engine.OUTCOME_BAD_SETTINGS, f"{label}: outcome {outcome}"
        assert clocks <= 3, f"{label}: refused after {clocks} clocks"
        assert all(value == 0 for value in seen.values()), f"{label}: result {seen}"
        assert int(dut.reads.value) == 0, f"{label}: capture read"
    # The model takes any basis count up to 40, the specification only up to CFG.max_basis
    model = engine.align(np.zeros(SMALL), np.zeros(SMALL), engine.Settings(basis_count=BUILD_BASIS + 1))
    dut._log.info("model outcome for %d basis terms: %d", BUILD_BASIS + 1, model.outcome)


@cocotb.test()
async def cancel(dut):
    """Cancel during the search, during the gain and during a pass, then align again."""
    bench = Bench(dut)
    await bench.reset()
    settings = engine.Settings()
    channel = Channel(delay=12.4, gain=0.7, phase=1.1)
    data = capture(SMALL, channel, 7, "single", settings)
    x, y = data.x, data.y
    expected = engine.align(x, y, settings)
    outcome, full, seen = await bench.align(settings, x, y)
    bench.check_result("before cancel", outcome, seen, expected)
    usable = engine.usable_count(SMALL, settings)

    for label, clocks in (("second envelope pass", 2500), ("gain", full - 20)):
        await bench.start(settings, SMALL, 0)
        await ClockCycles(dut.clk, clocks - 2)
        await bench.cancel()
        for _ in range(200):
            await FallingEdge(dut.clk)
            assert int(dut.done.value) >> 4 == 0, f"done after the cancel in the {label}"
        dut._log.info("cancelled in the %s, %d clocks after start", label, clocks)

    outcome, clocks, seen = await bench.align(settings, x, y, load=False)
    bench.check_result("after cancel", outcome, seen, expected)
    assert clocks == full, f"{clocks} clocks after a cancel, {full} before"
    dut.passes.value = 1
    dut.request_gap.value = 3
    dut.go.value = 1
    await FallingEdge(dut.clk)
    dut.go.value = 0
    await ClockCycles(dut.clk, usable // 2)
    await bench.cancel()
    await ClockCycles(dut.clk, 100)
    assert int(dut.passes_done.value) == 0
    dut._log.info("cancelled during a pass of the aligned stream")
    await run_channel(bench, "after cancel in a pass", settings, SMALL, channel, "single", 7, 1, 2)


@cocotb.test()
async def default_size_timing(dut):
    """An 8,192-sample capture at default settings against the clock bound of 12,808."""
    bench = Bench(dut)
    await bench.reset()
    settings = engine.Settings()
    await run_channel(bench, "default size", settings, DEFAULT, Channel(delay=12.4, gain=0.7, phase=1.1), "single",
                      8, 0, 1)


def test_align_smoke():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_align_tb", "test_align_smoke", here,
        filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_align_tb.sv",), build_name="align-smoke")
