"""Unit tests of the CFR peak detector against the bit-true reference."""

import math
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model import cfr_peak as model

MASK16 = 0xFFFF
QUIET_TAIL = 60


def pack_pair(pair):
    """Two complex samples into the 64-bit iq2_t layout (element 0 low, I below Q)."""
    word = 0
    for slot, (i, q) in enumerate(pair):
        word |= ((i & MASK16) | ((q & MASK16) << 16)) << (32 * slot)
    return word


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unpack_peak(word):
    """peak_t as (valid, slot, owner, alpha0, alpha1)."""
    def iq(base):
        return (signed(word >> base, 18), signed(word >> (base + 18), 18))
    return ((word >> 74) & 1, (word >> 73) & 1, (word >> 72) & 1, iq(0), iq(36))


async def start(dut):
    dut.rst_n.value = 0
    dut.clear.value = 0
    dut.x.value = 0
    dut.x0.value = 0
    dut.threshold.value = 0
    dut.pulse_len.value = 2
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_stream(dut, x, x0, threshold, pulse_len, clears=(), resets=()):
    """Drive one sample pair per clock from the clock of reset release, return the records seen.

    x and x0 hold complex samples, two per clock. threshold is one value or a list by clock.
    clears lists clocks with clear asserted and resets the clocks in which rst_n is driven low
    (from their falling edge).
    """
    clocks = len(x) // 2 + QUIET_TAIL
    seen = {}
    for clock in range(clocks):
        if clock > 0:
            await FallingEdge(dut.clk)
        word = int(dut.peak.value)
        valid, slot, owner, alpha0, alpha1 = unpack_peak(word)
        if valid:
            seen[clock] = (slot, owner, alpha0, alpha1)
        else:
            assert word == 0, f"clock {clock}: empty record with fields {word:#x}"
        pair = x[2 * clock:2 * clock + 2] if 2 * clock < len(x) else [(0, 0), (0, 0)]
        pair0 = x0[2 * clock:2 * clock + 2] if 2 * clock < len(x0) else [(0, 0), (0, 0)]
        dut.x.value = pack_pair(pair)
        dut.x0.value = pack_pair(pair0)
        dut.threshold.value = model.threshold_at(threshold, clock)
        dut.pulse_len.value = pulse_len
        dut.clear.value = 1 if clock in clears else 0
        dut.rst_n.value = 0 if clock in resets else 1
    return seen


def complex_samples(samples):
    return np.array([complex(i, q) for i, q in samples], dtype=np.complex128)


def expected_records(x, x0, threshold, pulse_len, clears=()):
    """Records by output clock, with the reset and clear flush applied as the guide states."""
    clocks = len(x) // 2 + QUIET_TAIL
    zeroed = set(range(model.PEAK_LATENCY))
    quiet = set(range(model.PEAK_LATENCY))
    for clock in clears:
        zeroed.update(range(clock, clock + model.PEAK_LATENCY + 1))
        quiet.update(range(clock + 1, clock + model.PEAK_LATENCY + 1))
    total = 2 * clocks
    xs = [(0, 0)] * total
    x0s = [(0, 0)] * total
    for n in range(min(len(x), total)):
        if n // 2 not in zeroed:
            xs[n] = x[n]
            x0s[n] = x0[n]
    records = model.detect(complex_samples(xs), complex_samples(x0s), threshold, pulse_len)

    # Convert the model records to the peak_t fields
    expected = {}
    for record in records:
        alpha0, alpha1 = ((int(alpha.real), int(alpha.imag)) for alpha in record.alpha)
        if record.clock < clocks and record.clock not in quiet:
            expected[record.clock] = (record.slot, record.owner, alpha0, alpha1)
    return expected


def compare(dut, name, seen, expected):
    """Fail on any difference, listing the first few."""
    clocks = sorted(set(seen) | set(expected))
    wrong = [(clock, expected.get(clock), seen.get(clock)) for clock in clocks
             if seen.get(clock) != expected.get(clock)]
    dut._log.info("%s: %d records expected, %d seen, %d differ",
                  name, len(expected), len(seen), len(wrong))
    for clock, want, got in wrong[:8]:
        dut._log.error("%s clock %d: expected %s, seen %s", name, clock, want, got)
    assert not wrong, f"{name}: {len(wrong)} records differ"


def lead_in(clocks=model.PEAK_LATENCY + 2):
    """Zero samples covering the flush after reset."""
    return [(0, 0)] * (2 * clocks)


def clip(value):
    return max(-32768, min(32767, int(round(value))))


def composite(rng, count, tones, rms):
    """Band-limited complex test signal split into two groups of tones."""
    groups = [[], []]
    for index in range(tones):
        freq = rng.uniform(-0.3, 0.3)
        amp = rng.uniform(0.3, 1.0)
        phase = rng.uniform(0, 2 * math.pi)
        groups[index % 2].append((freq, amp, phase))
    scale = rms / math.sqrt(sum(a * a for g in groups for _, a, _ in g) / 1.0)

    def tone_sum(group, n):
        value = sum(a * complex(math.cos(2 * math.pi * f * n + p), math.sin(2 * math.pi * f * n + p))
                    for f, a, p in group)
        return value * scale

    x = []
    x0 = []
    for n in range(count):
        part0 = tone_sum(groups[0], n)
        total = part0 + tone_sum(groups[1], n)
        x.append((clip(total.real), clip(total.imag)))
        x0.append((clip(part0.real), clip(part0.imag)))
    return x, x0


def bump(center, height, width, phase=0.0):
    """Smooth pulse peaking between or on samples, as a list of (n, complex value)."""
    result = []
    for n in range(int(center) - 12, int(center) + 14):
        envelope = height * math.exp(-((n - center) / width) ** 2)
        result.append((n, envelope * complex(math.cos(phase), math.sin(phase))))
    return result


def place(samples, pulses, group_share=1.0):
    """Add pulses into x (and the share of them into x0)."""
    x = list(samples)
    x0 = list(samples)
    for pulse in pulses:
        for n, value in pulse:
            i, q = x[n]
            x[n] = (i + int(round(value.real)), q + int(round(value.imag)))
            i0, q0 = x0[n]
            x0[n] = (i0 + int(round(value.real * group_share)), q0 + int(round(value.imag * group_share)))
    return x, x0


@cocotb.test()
async def random_composite(dut):
    """Random two-group composites at several thresholds and pulse lengths, bit-true."""
    rng = random.Random(11)
    await start(dut)
    # Samples, tones, rms, threshold as a quantile of |x|, pulse length
    cases = [(1800, 5, 6000, 0.90, 4), (1800, 12, 9000, 0.97, 16), (1500, 3, 12000, 0.95, 9),
             (1200, 8, 7000, 0.85, 2)]
    owners = set()
    for index, (count, tones, rms, quantile, pulse_len) in enumerate(cases):
        x, x0 = composite(rng, count, tones, rms)
        magnitudes = sorted(math.hypot(i, q) for i, q in x)
        threshold = int(magnitudes[int(quantile * len(magnitudes))])
        dut._log.info("composite case %d: %d samples, %d tones, threshold %d, pulse length %d",
                      index, count, tones, threshold, pulse_len)
        stream = lead_in() + x
        stream0 = lead_in() + x0
        clears = (0,) if index > 0 else ()
        seen = await run_stream(dut, stream, stream0, threshold, pulse_len, clears)
        expected = expected_records(stream, stream0, threshold, pulse_len, clears)
        compare(dut, f"composite {index}", seen, expected)
        owners.update(record[1] for record in expected.values())
        assert len(expected) >= 20, f"composite {index}: only {len(expected)} peaks"
    assert owners == {0, 1}, f"owners seen: {owners}"


@cocotb.test()
async def isolated_peaks(dut):
    """One peak per pulse length and slot, including out-of-range pulse lengths."""
    await start(dut)
    first = True
    for pulse_len in list(range(2, 17)) + [0, 1, 17, 31]:
        pulses = []
        samples = [(0, 0)] * (2 * (len(lead_in()) // 2 + 10 + 40 * 8 + 30))
        centers = []
        for slot in (0, 1):
            for offset in (0.0, 0.25, 0.5, 0.75):
                center = 2 * (len(lead_in()) // 2 + 10 + 40 * len(centers)) + slot + offset
                centers.append(center)
                pulses.append(bump(center, 20000, 2.5, phase=0.7 * len(centers)))
        x, x0 = place(samples, pulses, group_share=0.3)
        clears = () if first else (0,)
        first = False
        seen = await run_stream(dut, x, x0, 9000, pulse_len, clears)
        expected = expected_records(x, x0, 9000, pulse_len, clears)
        compare(dut, f"isolated, pulse length {pulse_len}", seen, expected)

        # Independent of the model: one record per bump, at the nearest sample, group 1 owns
        assert len(seen) == len(centers), f"pulse length {pulse_len}: {len(seen)} records"
        for (clock, record), center in zip(sorted(seen.items()), centers):
            nearest = math.floor(center + 0.5)
            assert clock == nearest // 2 + model.PEAK_LATENCY, f"record at clock {clock} for {center}"
            assert record[0] == nearest % 2, f"slot {record[0]} for {center}"
            assert record[1] == 1, "group 1 holds 70% and must own the peak"


@cocotb.test()
async def close_peaks_merged(dut):
    """Two peaks at distances 1 to 20 merge exactly when they lie within the pulse length."""
    await start(dut)
    first = True
    for pulse_len in (2, 5, 11, 16):
        samples = [(0, 0)] * (2 * 400)
        pulses = []
        pairs = []
        base = len(lead_in()) + 20
        for distance in range(1, 21):
            for larger_first in (True, False, None):
                first_height = 20000 if larger_first in (True, None) else 16000
                second_height = 16000 if larger_first is True else 20000
                pulses.append(bump(base, first_height, 0.8))
                pulses.append(bump(base + distance, second_height, 0.8))
                pairs.append((base, base + distance, larger_first))
                base += 60
        samples = [(0, 0)] * (base + 40)
        x, x0 = place(samples, pulses, group_share=0.6)
        clears = () if first else (0,)
        first = False
        seen = await run_stream(dut, x, x0, 8000, pulse_len, clears)
        expected = expected_records(x, x0, 8000, pulse_len, clears)
        compare(dut, f"close pairs, pulse length {pulse_len}", seen, expected)

        # Independent of the model: merged pairs give one record, at the larger or the earlier
        for early, late, larger_first in pairs:
            near = [clock - model.PEAK_LATENCY for clock in seen
                    if early - 3 <= 2 * (clock - model.PEAK_LATENCY) <= late + 3]
            if late - early <= pulse_len:
                assert len(near) == 1, f"pair {early},{late} L={pulse_len}: {len(near)} records"
                keep = early if larger_first in (True, None) else late
                assert near[0] == keep // 2, f"pair {early},{late}: kept clock {near[0]}"
            elif late - early > pulse_len + 2:
                assert len(near) == 2, f"pair {early},{late} L={pulse_len}: {len(near)} records"


@cocotb.test()
async def threshold_around_peak(dut):
    """Peaks on and between samples against thresholds at, just below and just above them."""
    await start(dut)
    first = True
    for offset in (0.0, 0.375):
        samples = [(0, 0)] * (2 * 160)
        center = len(lead_in()) + 30 + offset
        x, x0 = place(samples, [bump(center, 15000, 1.5, phase=0.4)], group_share=0.5)

        # Largest interpolated power of the bump, from the reference interpolator alone
        grid_i, grid_q = model.interpolate(complex_samples(x))
        peak_power = int(np.max(grid_i * grid_i + grid_q * grid_q))
        root = math.isqrt(peak_power)
        dut._log.info("offset %.3f: peak power %d, floor root %d", offset, peak_power, root)
        for threshold in (root - 2, root - 1, root, root + 1, 0, 65535):
            clears = () if first else (0,)
            first = False
            seen = await run_stream(dut, x, x0, threshold, 4, clears)
            expected = expected_records(x, x0, threshold, 4, clears)
            compare(dut, f"offset {offset}, threshold {threshold}", seen, expected)
            if threshold in (0, 65535) or threshold * threshold >= peak_power:
                assert not seen, f"threshold {threshold} must give no record"
            if 0 < threshold and threshold * threshold < peak_power \
                    and math.sqrt(peak_power) - threshold < 0.4:
                dut._log.info("threshold %d: above it by less than half an LSB", threshold)
                assert not seen, "an excess that rounds to zero must give no record"
            if 0 < threshold <= root - 2:
                assert len(seen) == 1, f"threshold {threshold} must give one record"


@cocotb.test()
async def dense_peaks(dut):
    """Peaks on nearly every sample: at most one record a clock, fixed latency, bit-true."""
    rng = random.Random(23)
    await start(dut)
    first = True
    for pulse_len in (2, 3, 16):
        x = lead_in()
        x0 = lead_in()
        for n in range(3000):
            amp = rng.choice((3000, 30000, 12000, 31000, 25000))
            angle = rng.uniform(0, 2 * math.pi)
            x.append((int(amp * math.cos(angle)), int(amp * math.sin(angle))))
            x0.append((clip(amp * rng.uniform(-0.5, 1.2) * math.cos(angle)),
                       clip(amp * rng.uniform(-0.5, 1.2) * math.sin(angle))))
        clears = () if first else (0,)
        first = False
        seen = await run_stream(dut, x, x0, 10000, pulse_len, clears)
        expected = expected_records(x, x0, 10000, pulse_len, clears)
        compare(dut, f"dense, pulse length {pulse_len}", seen, expected)
        if pulse_len == 2:
            assert len(seen) > 300, f"only {len(seen)} records in the dense run"


@cocotb.test()
async def ties_and_plateaus(dut):
    """Small integer signals and flat pulses, where equal powers decide every tie rule."""
    rng = random.Random(31)
    await start(dut)
    first = True
    for pulse_len, threshold, span in ((2, 1, 3), (5, 2, 4), (16, 1, 2)):
        x = lead_in()
        x0 = lead_in()
        for n in range(2000):
            x.append((rng.randint(-span, span), rng.randint(-span, span)))
            x0.append((rng.randint(-span, span), rng.randint(-span, span)))
        clears = () if first else (0,)
        first = False
        seen = await run_stream(dut, x, x0, threshold, pulse_len, clears)
        expected = expected_records(x, x0, threshold, pulse_len, clears)
        compare(dut, f"small values, pulse length {pulse_len}", seen, expected)
        assert len(expected) > 50, f"only {len(expected)} records"

    # Flat pulses of 1 to 12 samples, on both slots
    x = lead_in()
    for length in range(1, 13):
        for slot in (0, 1):
            x += [(0, 0)] * (40 + slot) + [(20000, -7000)] * length + [(0, 0)] * (40 - slot)
    x0 = [(i // 3, q // 3) for i, q in x]
    seen = await run_stream(dut, x, x0, 12000, 6, (0,))
    expected = expected_records(x, x0, 12000, 6, (0,))
    compare(dut, "flat pulses", seen, expected)


@cocotb.test()
async def clear_mid_stream(dut):
    """Clear of one and of five clocks in the middle of a composite stream."""
    rng = random.Random(5)
    await start(dut)
    x, x0 = composite(rng, 2400, 6, 9000)
    x = lead_in() + x
    x0 = lead_in() + x0
    clears = (400, 700, 701, 702, 703, 704, 1000)
    seen = await run_stream(dut, x, x0, 16000, 7, clears)
    expected = expected_records(x, x0, 16000, 7, clears)
    compare(dut, "clear mid-stream", seen, expected)
    for clock in clears:
        quiet = [c for c in seen if clock < c <= clock + model.PEAK_LATENCY]
        assert not quiet, f"records at {quiet} after clear at {clock}"


@cocotb.test()
async def reset_mid_stream(dut):
    """rst_n asserted for three clocks in the middle of a composite stream acts like clear."""
    rng = random.Random(7)
    await start(dut)
    x, x0 = composite(rng, 1600, 6, 9000)
    x = lead_in() + x
    x0 = lead_in() + x0
    resets = (500, 501, 502)
    seen = await run_stream(dut, x, x0, 15000, 5, resets=resets)
    expected = expected_records(x, x0, 15000, 5, resets)
    compare(dut, "reset mid-stream", seen, expected)
    quiet = [clock for clock in seen if 500 < clock <= 502 + model.PEAK_LATENCY]
    assert not quiet, f"records at {quiet} during and after reset"


@cocotb.test()
async def threshold_change_mid_stream(dut):
    """Threshold changes swept across isolated peaks and through a composite, bit-true."""
    await start(dut)
    region = 80
    sweep = range(0, 40)
    pairs = [(9000, 14000), (14000, 9000), (9000, 25000), (25000, 9000), (9000, 0), (0, 9000)]

    # Move the change across each peak, from its input clock to past the excess
    base = len(lead_in()) // 2
    thresholds = [pairs[0][0]] * base
    pulses = []
    swept = []
    for low, high in pairs:
        for delay in sweep:
            start_clock = len(thresholds)
            peak_clock = start_clock + region // 2
            change = peak_clock + delay
            thresholds += [low] * (change - start_clock) + [high] * (start_clock + region - change)
            pulses.append(bump(2 * peak_clock + 0.25, 20000, 2.5, phase=0.3 * len(pulses)))
            swept.append((peak_clock, low, high, delay))
    samples = [(0, 0)] * (2 * len(thresholds) + 2 * region)
    x, x0 = place(samples, pulses, group_share=0.4)
    dut._log.info("%d peaks with a threshold change 0 to %d clocks after them", len(swept),
                  sweep[-1])
    seen = await run_stream(dut, x, x0, thresholds, 6, (0,))
    expected = expected_records(x, x0, thresholds, 6, (0,))
    compare(dut, "swept change", seen, expected)

    # Independent of the model: a rise to 25000 removes the peak only if it came before its lead
    for peak_clock, low, high, delay in swept:
        if (low, high) != (9000, 25000):
            continue
        near = [clock for clock in seen if abs(clock - model.PEAK_LATENCY - peak_clock) <= 2]
        if delay > model.THRESHOLD_LEAD + 1:
            assert len(near) == 1, f"peak at clock {peak_clock}, change {delay} later: {near}"
        elif delay < model.THRESHOLD_LEAD - 1:
            assert not near, f"peak at clock {peak_clock}, change {delay} later: {near}"

    # Change the threshold every few clocks in a composite
    rng = random.Random(41)
    x, x0 = composite(rng, 2400, 8, 8000)
    x = lead_in() + x
    x0 = lead_in() + x0
    magnitudes = sorted(math.hypot(i, q) for i, q in x)
    levels = [int(magnitudes[int(q * len(magnitudes))]) for q in (0.8, 0.9, 0.95, 0.98)]
    thresholds = []
    while len(thresholds) < len(x) // 2:
        level = rng.choice(levels + [0, 65535]) if rng.random() < 0.1 else rng.choice(levels)
        thresholds += [level] * rng.randint(1, 30)
    changes = sum(1 for index in range(1, len(thresholds))
                  if thresholds[index] != thresholds[index - 1])
    dut._log.info("composite with %d threshold changes over levels %s", changes, levels)
    seen = await run_stream(dut, x, x0, thresholds, 5, (0,))
    expected = expected_records(x, x0, thresholds, 5, (0,))
    compare(dut, "composite with changes", seen, expected)
    assert len(expected) >= 50, f"only {len(expected)} peaks"


def test_cfr_peak():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_cfr_peak_tb", "test_cfr_peak", here,
        filelists=("rtl/common.f", "rtl/cfr_peak.f"),
        extra_sources=(here / "sdf_cfr_peak_tb.sv",),
        build_name="peak-cfr_peak")
