"""Alignment smoke test on PA-model captures against the reference model."""

from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from engine_bench import fbits, pack, pack_settings, pa_capture
from model import engine

CLOCK_PS = 2712
TIMEOUT = 40000
SMALL = 2048
DEFAULT = 8192
BUILD_BASIS = 24
MAX_WAIT = 16
PHASES = 8


def pack_start(words, buffer=0, start=1, cancel=0):
    return pack([(1, start), (2, 0), (1, cancel), (2, 0), (1, buffer), (13, words)])


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_result(word):
    return {"inv_gain_im": word & 0xFFFFFFFF, "inv_gain_re": (word >> 32) & 0xFFFFFFFF,
            "shift": (word >> 64) & 0x3F, "gq": signed(word >> 70, 18), "gi": signed(word >> 88, 18),
            "delay_eighths": (word >> 106) & 0xFFF}


def model_result(result):
    """Result fields the unit reports for a model outcome."""
    fields = {"inv_gain_im": 0, "inv_gain_re": 0, "shift": 0, "gq": 0, "gi": 0, "delay_eighths": 0}
    if result.outcome == engine.OUTCOME_ALIGN_EDGE:
        fields["delay_eighths"] = 8 * result.lag
    elif result.outcome in (engine.OUTCOME_OK, engine.OUTCOME_ALIGN_WEAK):
        fields["delay_eighths"] = result.delay_eighths
        fields["inv_gain_re"] = fbits(result.inv_gain[0])
        fields["inv_gain_im"] = fbits(result.inv_gain[1])
        if result.outcome == engine.OUTCOME_OK:
            fields.update(shift=result.shift, gi=result.gi, gq=result.gq)
    return fields


def pack_iq(value):
    return ((int(value.imag) & 0xFFFF) << 16) | (int(value.real) & 0xFFFF)


def unpack_error(word):
    return complex(signed(word, 18), signed(word >> 18, 18))


def unpack_iq(word):
    return complex(signed(word, 16), signed(word >> 16, 16))


def clock_bound(settings, length):
    window = min(2048, engine.usable_count(length, settings))
    return (settings.lag_blocks + 1) * (window + 32) + 200


class Bench:
    def __init__(self, dut):
        self.dut = dut
        for name in ("start", "settings", "load_valid", "load_buffer", "load_addr", "load_ref",
                     "load_obs", "go", "passes", "request_gap", "peek_addr"):
            getattr(dut, name).value = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    async def load(self, x, y, buffer):
        dut = self.dut
        dut._log.info("loading %d samples into buffer %d", len(x), buffer)
        dut.load_buffer.value = buffer
        for index, (xs, ys) in enumerate(zip(x, y)):
            await FallingEdge(dut.clk)
            dut.load_valid.value = 1
            dut.load_addr.value = index
            dut.load_ref.value = pack_iq(xs)
            dut.load_obs.value = pack_iq(ys)
        await FallingEdge(dut.clk)
        dut.load_valid.value = 0

    async def start(self, settings, length, buffer):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.settings.value = pack_settings(settings)
        dut.start.value = pack_start(length // 2, buffer)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        # The unit must hold its own copy of the settings
        dut.settings.value = 0

    async def cancel(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = pack_start(0, start=0, cancel=1)
        await FallingEdge(dut.clk)
        dut.start.value = 0

    async def wait_done(self):
        """Return the outcome and the clocks from start to done, leaving the clock after done current."""
        dut = self.dut
        clocks = 1
        while True:
            done = int(dut.done.value)
            if done >> 4:
                return done & 0xF, clocks
            await FallingEdge(dut.clk)
            clocks += 1
            assert clocks < TIMEOUT, "no done"

    async def align(self, settings, x, y, buffer=0, load=True):
        if load:
            await self.load(x, y, buffer)
        await self.start(settings, len(x), buffer)
        outcome, clocks = await self.wait_done()
        seen = unpack_result(int(self.dut.result.value))
        return outcome, clocks, seen

    async def passes(self, count, gap, usable):
        """Play the accumulator for count passes, return the stream of the first pass."""
        dut = self.dut
        dut.passes.value = count
        dut.request_gap.value = gap
        dut.go.value = 1
        await FallingEdge(dut.clk)
        dut.go.value = 0
        for _ in range(count * (usable + 40) + 100):
            await FallingEdge(dut.clk)
            if int(dut.passes_done.value) == count:
                break
        done = int(dut.passes_done.value)
        assert done == count, f"{done} of {count} passes finished"
        assert int(dut.gaps.value) == 0, f"{int(dut.gaps.value)} gaps in the stream"
        assert int(dut.mismatches.value) == 0, f"{int(dut.mismatches.value)} samples differ between passes"
        assert int(dut.samples.value) == usable, f"{int(dut.samples.value)} samples, expected {usable}"
        wait = int(dut.longest_wait.value)
        assert 1 <= wait <= MAX_WAIT, f"first sample {wait} clocks after the request"
        x = []
        e = []
        for index in range(usable):
            dut.peek_addr.value = index
            await FallingEdge(dut.clk)
            x.append(unpack_iq(int(dut.peek_x.value)))
            e.append(unpack_error(int(dut.peek_e.value)))
        return np.array(x), np.array(e), wait

    def check_result(self, label, outcome, seen, expected):
        want = model_result(expected)
        assert outcome == expected.outcome, \
            f"{label}: outcome {outcome} ({engine.OUTCOME_NAMES.get(outcome)}), model {expected.outcome}"
        assert seen == want, f"{label}: result {seen}, model {want}"


async def run_channel(bench, label, settings, length, channel, seed, buffer, gap):
    dut = bench.dut
    x, y = pa_capture(length, seed, **channel)
    expected = engine.align(x, y, settings)
    outcome, clocks, seen = await bench.align(settings, x, y, buffer)
    bound = clock_bound(settings, length)
    dut._log.info("%s: outcome %d in %d clocks (bound %d), delay %.3f samples against %.3f, "
                  "gain %.4f at %.3f rad against %.4f at %.3f", label, outcome, clocks, bound,
                  seen["delay_eighths"] / 8, channel["delay"],
                  1 / abs(complex(fp_value(seen["inv_gain_re"]), fp_value(seen["inv_gain_im"])) or 1),
                  -np.angle(complex(fp_value(seen["inv_gain_re"]), fp_value(seen["inv_gain_im"]))),
                  channel["gain"], channel["phase"])
    bench.check_result(label, outcome, seen, expected)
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


def fp_value(word):
    return float(np.array(word, dtype=np.uint32).view(np.float32))


@cocotb.test()
async def pa_channels(dut):
    """Integer and fractional delays with gain and phase on PA-model captures, result and stream."""
    bench = Bench(dut)
    await bench.reset()
    cases = [
        ("fraction 0.4", engine.Settings(), dict(delay=12.4, gain=0.7, phase=1.1), 1, 0, 1),
        ("integer delay", engine.Settings(lag_first=8, lag_blocks=2),
         dict(delay=20.0, gain=1.3, phase=-2.0), 2, 1, 5),
        ("fraction 0.75, low gain", engine.Settings(lag_blocks=3),
         dict(delay=37.75, gain=0.05, phase=2.9), 3, 0, 16),
    ]
    for label, settings, channel, seed, buffer, gap in cases:
        await run_channel(bench, label, settings, SMALL, channel, seed, buffer, gap)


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
    rng = np.random.default_rng(9)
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
    channel = dict(delay=12.4, gain=0.7, phase=1.1)
    x, y = pa_capture(SMALL, 7, **channel)
    expected = engine.align(x, y, settings)
    outcome, full, seen = await bench.align(settings, x, y)
    bench.check_result("before cancel", outcome, seen, expected)
    usable = engine.usable_count(SMALL, settings)

    for label, clocks in (("second integer pass", 2500), ("gain", full - 20)):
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
    await run_channel(bench, "after cancel in a pass", settings, SMALL, channel, 7, 1, 2)


@cocotb.test()
async def default_size_timing(dut):
    """An 8,192-sample capture at default settings against the clock bound of 10,600."""
    bench = Bench(dut)
    await bench.reset()
    settings = engine.Settings()
    await run_channel(bench, "default size", settings, DEFAULT, dict(delay=12.4, gain=0.7, phase=1.1), 8, 0, 1)


def test_align_smoke():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_align_tb", "test_align_smoke", here,
        filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_align_tb.sv",), build_name="align-smoke")
