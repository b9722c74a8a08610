"""CFR rework study"""

import argparse
import json
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import asdict, dataclass, replace
from functools import lru_cache
from pathlib import Path

import numpy as np
from scipy.signal import lfilter

from model import branch, cfr_peak, combiner
from model.cfr_cancel import ALLOWANCE_SHIFT, BUCKET_MAX, FAST_MARGIN_SHIFT
from model.config import BranchConfig, CfrStageConfig
from nr.measure import band_evm, downconvert, evm, papr
from nr.program import expected_rms, pulse_plan, spill_plan, threshold_word
from nr.pulse import cfr_weights, pulse_energy, pulse_shape
from nr.waveform import (CASES, NRB_30KHZ, OUTPUT_RATE, Carrier, backoff_rms, modulate, nco_word,
                         quantize, word_frequency)

SYMBOLS = 40
EVM_MARGIN = 0.3
PAPR_TARGET_DB = 7.5
PEAK_TAP_MARGIN = 20
FLOAT_GENERATORS = 8
FAST_MARGIN = 1.25

# Plans beside the case file's own
EXTRA_PLANS = {
    "single100": {"backoff_db": 21.0, "carriers": [
        {"bandwidth_mhz": 100, "modulation": "256qam", "offset_mhz": 0.0, "group": 0, "seed": 301}]},
    "uneven": {"backoff_db": 21.0, "carriers": [
        {"bandwidth_mhz": 100, "modulation": "256qam", "offset_mhz": -180.0, "group": 0, "seed": 101},
        {"bandwidth_mhz": 20, "modulation": "qpsk", "offset_mhz": -70.0, "group": 0, "seed": 102,
         "power_db": -6.0},
        {"bandwidth_mhz": 50, "modulation": "64qam", "offset_mhz": 40.0, "group": 1, "seed": 103,
         "power_db": -3.0},
        {"bandwidth_mhz": 100, "modulation": "16qam", "offset_mhz": 170.0, "group": 1, "seed": 104}]},
}
EXTRA_PLANS["drop"] = dict(json.loads((CASES / "nr_frames.json").read_text())["mixed"], drop=(1, 20, -10.0))


@dataclass(frozen=True)
class Design:
    half: int = 32
    fractional: bool = False
    weights: str = "assumed"
    admission: str = "shift"
    leak: int = 14
    share: float = 0.8
    gate: bool = True
    budget: float = 0.025
    generators: int = FLOAT_GENERATORS
    second_len: int = 8
    split: str = "present"
    level_db: float = 2.0
    knee: float = 0.875
    group0_budget: float = 0.0
    group_budgets: tuple = ()
    burst_fix: bool = False
    fast_shift: int = 4
    room_shift: int = 3
    bucket_cap: bool = True
    later_room_shift: int = 0


@dataclass
class Frame:
    name: str
    carriers: list
    config: BranchConfig
    bus: dict
    energy: np.ndarray
    rms: float


def load_carriers(name, symbols):
    if name in EXTRA_PLANS:
        plan = EXTRA_PLANS[name]
    else:
        plan = json.loads((CASES / "nr_frames.json").read_text())[name]
    carriers = []
    for spec in plan["carriers"]:
        carrier = modulate(Carrier(**spec), symbols)
        carrier.samples = quantize(carrier.waveform, backoff_rms(plan["backoff_db"] - carrier.power_db))
        carriers.append(carrier)

    # Drop one carrier's power in mid-frame
    if "drop" in plan:
        index, symbol, step_db = plan["drop"]
        carrier = carriers[index]
        start = carrier.symbol_starts[symbol] - carrier.cp_lengths[symbol]
        scaled = carrier.waveform.copy()
        scaled[start:] *= 10 ** (step_db / 20)
        carrier.samples = quantize(scaled, backoff_rms(plan["backoff_db"] - carrier.power_db))
    return carriers


def drop_sample(frame):
    """First output sample after the power drop of plan drop."""
    index, symbol, _ = EXTRA_PLANS[frame.name]["drop"]
    carrier = frame.carriers[index]
    return 6 * int(carrier.symbol_starts[symbol] - carrier.cp_lengths[symbol])


def build_frame(name, symbols, design=Design()):
    """Combiner bus of a plan through the bit-true combiner, with the carriers programmed as in the tests."""
    carriers = load_carriers(name, symbols)
    tables, energies, weights, _ = pulse_plan(carriers)
    config = BranchConfig()
    for index, carrier in enumerate(carriers):
        settings = config.carriers[index]
        settings.enable = True
        settings.group = carrier.group
        settings.freq = nco_word(carrier.offset_mhz * 1e6)
        settings.evm_budget = min(0xFFFF, int(round(design.budget * 65536)))
        settings.cfr_weight = int(round(weights[index] * 32768))
        settings.pulse_energy = min(0xFFFF, int(round(energies[index] * 1024)))
        settings.pulse = np.asarray(tables[index], dtype=np.int64)
    for source, row in enumerate(spill_plan(carriers)):
        config.cfr_spill[source][:len(row)] = row
    inputs = [carrier.samples for carrier in carriers]
    inputs += [np.zeros(len(carriers[0].samples))] * (4 - len(carriers))
    bus = combiner.combine(inputs, config)
    energy = 4.0 * np.asarray(bus["energy"], dtype=float)[:len(carriers)]
    return Frame(name, carriers, config, bus, energy, expected_rms(carriers))


def measure(samples, frame):
    """PAPR over the frame and every carrier's EVM, as the NR tests measure them."""
    results = [evm(samples, carrier, frame.config.carriers[index].freq)
               for index, carrier in enumerate(frame.carriers)]
    start = min(result.delay for result in results)
    length = len(frame.carriers[0].samples) * 6
    return papr(samples[start:start + length]), [result.percent for result in results]


# Bit-true runs

def carrier_budgets(frame, design):
    """Budget of every carrier, from the group budgets where they are given."""
    if design.group_budgets:
        return [design.group_budgets[carrier.group] for carrier in frame.carriers]
    return [design.group0_budget if design.group0_budget and carrier.group == 0 else design.budget
            for carrier in frame.carriers]


def run_bittrue(frame, thresholds_db, design):
    config = frame.config
    for carrier, budget in zip(config.carriers, carrier_budgets(frame, design)):
        carrier.evm_budget = min(0xFFFF, int(round(budget * 65536)))
    config.cfr = [CfrStageConfig(threshold=threshold_word(frame.rms, thresholds_db[stage]),
                                 pulse_len=8 if stage == 0 else design.second_len,
                                 leak_shift=design.leak,
                                 share=min(0xFFFF, int(round((design.share if stage == 0 else 1.0) * 65536))))
                  for stage in range(2)]
    out, _, _ = branch.run_cfr(frame.bus, config)
    return out["x"].reshape(-1)


# Floating-point stage model

def kaiser(t, half, beta=6.0):
    """Kaiser window of 2 * half - 1 points evaluated at any offset t."""
    ratio = np.clip(np.asarray(t, dtype=float) / (half - 1), -1.0, 1.0)
    return np.i0(beta * np.sqrt(1.0 - ratio ** 2)) / np.i0(beta)


def pulse(carrier, half, delay):
    """Carrier pulse at offsets -half + 1 to half - 1 for a peak delay samples after the sample."""
    t = np.arange(-half + 1, half) - delay
    return np.sinc(carrier.occupied_hz / OUTPUT_RATE * t) * kaiser(t, half) * (np.abs(t) <= half - 1)


def peak_candidates(samples, threshold, first=0):
    """M(n), p(n) and the quarter-sample offset of each sample's candidate, as the detector finds them."""
    count = len(samples)
    limit = np.full(4 * count, threshold * threshold, dtype=np.int64)
    limit[:4 * first] = np.iinfo(np.int64).max
    grid_i, grid_q = cfr_peak.interpolate(np.round(samples))
    power = grid_i * grid_i + grid_q * grid_q
    before = np.concatenate([[0], power[:-1]])
    after = np.concatenate([power[1:], [0]])
    qualifying = (power > before) & (power >= after) & (power > limit)
    padded = np.concatenate([[0, 0], np.where(qualifying, power, 0), [0, 0]])
    owned = np.stack([padded[4 * np.arange(count) + 2 + offset] for offset in (-2, -1, 0, 1)], axis=1)
    best = np.argmax(owned, axis=1)
    best_power = owned[np.arange(count), best]
    point = np.clip(4 * np.arange(count) + best - 2, 0, len(grid_i) - 1)
    value = np.where(best_power > 0, grid_i[point] + 1j * grid_q[point], 0)
    return best_power, value, (best - 2) / 4.0


class Bucket:
    """Leaky bucket of measured cancellation energy, advanced clock by clock in blocks."""

    def __init__(self, leak):
        self.decay = 1.0 - 2.0 ** -leak
        self.value = 0.0
        self.clock = -1

    def advance(self, clock, energy_by_clock):
        if clock <= self.clock:
            return self.value
        block = energy_by_clock(self.clock + 1, clock + 1)
        ages = np.arange(len(block) - 1, -1, -1)
        self.value = self.value * self.decay ** (clock - self.clock) + float(np.sum(block * self.decay ** ages))
        self.clock = clock
        return self.value


class HeldBucket:
    """Bucket of the gate with the hold level and the leak cap, advanced clock by clock.

    The leak base is the cap where the cap flag of the clock before was set (cap below the bucket,
    bucket not above the allowance) and the bucket otherwise. The float leak is the exact leak.
    """

    def __init__(self, leak, allowance, cap, room_shift):
        self.rate = 2.0 ** -leak
        self.saved_rate = 2.0 ** -room_shift
        self.allowance = allowance.tolist()
        self.cap = cap.tolist()
        self.value = 0.0
        self.floor = 0.0
        self.saved = 0.0
        self.capped = False
        self.clock = -1

    def advance(self, clock, energy_by_clock):
        if clock <= self.clock:
            return self.value
        block = energy_by_clock(self.clock + 1, clock + 1).tolist()
        value, floor, saved, capped = self.value, self.floor, self.saved, self.capped
        for now, measured in zip(range(self.clock + 1, clock + 1), block):
            allowance = self.allowance[now]
            cap = self.cap[now]
            lost = cap * self.rate if capped else value * self.rate
            capped = cap < value <= allowance * 1.125
            held = floor
            floor = max(0.0, allowance - saved)
            saved = allowance * self.saved_rate
            value = max(value - lost + measured, held)
        self.value, self.floor, self.saved, self.capped = value, floor, saved, capped
        self.clock = clock
        return value


def carrier_powers(frame, leak):
    decay = 1.0 - 2.0 ** -leak
    return np.array([lfilter([1.0], [1.0, -decay], energy) for energy in frame.energy])


def gate_meter(slow, fast):
    """Meter of the leak cap, the slow meter or the fast one on its scale with a quarter's margin."""
    return np.minimum(slow, FAST_MARGIN * fast)


def meter_weights(frame, shapes, design):
    """Weights in proportion to budget times the square root of power over pulse energy, per group."""
    powers = frame.energy.mean(axis=1)
    raw = np.array([design.budget * np.sqrt(power / pulse_energy(shape)) for power, shape in zip(powers, shapes)])
    weights = np.zeros(len(raw))
    for group in (0, 1):
        members = [index for index, carrier in enumerate(frame.carriers) if carrier.group == group]
        if members:
            weights[members] = raw[members] / raw[members].sum()
    return weights


def fraction_that_fits(room, energy, steps):
    """Largest amplitude fraction from steps (descending) whose energy fits the room, else 0."""
    for step in steps:
        if step * step * energy <= room:
            return step
    return 0.0


SHIFT_STEPS = (1.0, 0.5, 0.25, 0.125)
FINE_STEPS = tuple(k / 16 for k in range(16, 0, -1))


def run_stage(stage, frame, design, x, x0, earlier, threshold, pulse_len, raw, first=0):
    """One stage in floating point; returns x, x0, own cancellation per carrier and counts."""
    count = len(x)
    carriers = frame.carriers
    half = design.half
    span = 2 * half - 1
    offsets = np.arange(-half + 1, half)
    omegas = [2 * np.pi * word_frequency(frame.config.carriers[index].freq) / OUTPUT_RATE
              for index in range(len(carriers))]

    # Shape every carrier's pulse for each quarter offset, at its frequency from the peak point
    delays = (-0.5, -0.25, 0.0, 0.25) if design.fractional else (0.0,)
    shapes = {}
    for index, carrier in enumerate(carriers):
        for delay in delays:
            shape = pulse(carrier, half, delay)
            shapes[index, delay] = shape * np.exp(1j * omegas[index] * (offsets - delay))
    plain = [pulse(carrier, half, 0.0) for carrier in carriers]
    energies = [pulse_energy(shape[half - 1:]) for shape in plain]
    if design.weights == "meter":
        weights = meter_weights(frame, [shape[half - 1:] for shape in plain], design)
    else:
        weights = cfr_weights(carriers, [shape[half - 1:] for shape in plain])

    # Find and merge the peaks
    own = np.zeros((len(carriers), count + 2 * half + 4), dtype=complex)
    best_power, value, fraction = peak_candidates(x, threshold, first)
    peaks = cfr_peak.merge(best_power, cfr_peak.effective_length(pulse_len))

    # Prepare meters, budgets and buckets
    share = design.share if stage == 0 else 1.0
    powers = carrier_powers(frame, design.leak)
    budgets = [design.group0_budget if design.group0_budget and carrier.group == 0 else design.budget
               for carrier in carriers]
    if design.burst_fix:
        # Take the allowance from the slow meter and only the leak cap from the fast one
        fast = carrier_powers(frame, design.leak - design.fast_shift) * 2 ** design.fast_shift
        caps = gate_meter(powers, fast)
        room_shift = design.later_room_shift if stage and design.later_room_shift else design.room_shift
        buckets = [HeldBucket(design.leak, budget ** 2 * share * power, budget ** 2 * share * cap, room_shift)
                   for budget, power, cap in zip(budgets, powers, caps)]
    else:
        buckets = [Bucket(design.leak) for _ in carriers]
    flights = [[] for _ in carriers]

    def measured(index):
        def energy_by_clock(first, last):
            lo, hi = 2 * first, 2 * last
            total = own[index, lo:hi] + (earlier[index, lo:hi] if earlier is not None else 0)
            power = np.abs(total) ** 2
            if len(power) % 2:
                power = np.append(power, 0.0)
            return power.reshape(-1, 2).sum(axis=1)
        return energy_by_clock

    ends = []
    stats = {"peaks": 0, "drops": 0, "refused": 0, "fractions": 0, "charged": [0.0] * len(carriers)}
    for n in peaks:
        p = value[n]
        magnitude = abs(p)
        alpha = p * (1.0 - threshold / magnitude)
        stats["peaks"] += 1

        # Split between the groups
        parts, owner = split_excess(design, alpha, x[n], x0[n], raw, n)

        # Allocate a generator
        ends = [end for end in ends if end[0] > n]
        if len(ends) >= design.generators:
            stats["drops"] += 1
            continue
        ends.append((n + 2 * half, owner))

        # Gate and add every carrier's part
        tap_clock = (n - half - PEAK_TAP_MARGIN) // 2
        delay = fraction[n] if design.fractional else 0.0
        for index, carrier in enumerate(carriers):
            gamma = parts[carrier.group] * weights[index]
            if gamma == 0:
                continue
            predicted = abs(gamma) ** 2 * energies[index]
            scale = 1.0
            if design.gate:
                flights[index] = [(clock, charge) for clock, charge in flights[index] if clock > tap_clock]
                in_flight = sum(charge for _, charge in flights[index])
                bucket = buckets[index].advance(tap_clock, measured(index)) if tap_clock >= 0 else 0.0
                allowance = budgets[index] ** 2 * share * powers[index][max(tap_clock, 0)]

                # Keep the held bucket within the allowance where the design caps it
                if design.burst_fix and design.bucket_cap:
                    bucket = min(bucket, allowance)
                    buckets[index].value = bucket
                room = allowance - bucket - in_flight
                scale = admit(design, room, predicted, magnitude, threshold, bucket + in_flight, allowance)
                if scale < 1.0:
                    stats["refused"] += 1
                    if scale > 0.0:
                        stats["fractions"] += 1
                if scale == 0.0:
                    continue
                flights[index].append(((n + half) // 2 + 1, scale * scale * predicted))
            stats["charged"][index] += scale * scale * predicted
            start = n - half + 1
            if start < 0:
                continue
            own[index, start:start + span] += scale * gamma * shapes[index, delay]

    # Subtract every carrier's cancellation
    own = own[:, :count]
    total = own.sum(axis=0)
    group0 = sum(own[index] for index, carrier in enumerate(carriers) if carrier.group == 0)
    return x - total, x0 - group0, own, stats


def split_excess(design, alpha, sample, sample0, raw, n):
    """Group parts of the excess and the owner, by the in-phase rule or against the raw composite."""
    if design.split == "carried":
        share0 = inphase_share(raw[1][n], raw[0][n])
        target = share0 * (alpha + raw[0][n] - sample) - (raw[1][n] - sample0)

        # Clip each component between zero and the excess
        part0 = complex(*(min(max(value, min(0.0, limit)), max(0.0, limit))
                          for value, limit in ((target.real, alpha.real), (target.imag, alpha.imag))))

        # Take the owner from the larger component of the excess
        if abs(alpha.real) >= abs(alpha.imag):
            owner = 0 if (2 * target.real - alpha.real) * np.sign(alpha.real) >= 0 else 1
        else:
            owner = 0 if (2 * target.imag - alpha.imag) * np.sign(alpha.imag) >= 0 else 1
        return (part0, alpha - part0), owner
    if design.split == "accounted" and raw is not None:
        raw_x, raw_x0 = raw[0][n], raw[1][n]
        share0 = inphase_share(raw_x0, raw_x)
        done = raw_x - sample
        done0 = raw_x0 - sample0
        part0 = share0 * (alpha + done) - done0

        # Clamp by the sign of each part along the excess
        if (part0 * np.conj(alpha)).real <= 0:
            part0 = 0j
        elif ((alpha - part0) * np.conj(alpha)).real <= 0:
            part0 = alpha
    else:
        share0 = inphase_share(sample0, sample)
        part0 = share0 * alpha
    return (part0, alpha - part0), 0 if abs(part0) >= abs(alpha - part0) else 1


def inphase_share(part, whole):
    total = abs(whole) ** 2
    inphase = (part * np.conj(whole)).real
    if inphase <= 0 or total == 0:
        return 0.0
    return min(inphase / total, 1.0)


def admit(design, room, predicted, magnitude, threshold, spent, allowance):
    if design.admission == "shift":
        return fraction_that_fits(room, predicted, SHIFT_STEPS)
    if design.admission == "fine":
        return fraction_that_fits(room, predicted, FINE_STEPS)

    # Raise the level the peak is cancelled to as the bucket fills, in eighths above the knee
    fill = spent / allowance if allowance > 0 else 1.0
    step = int(np.clip(np.floor((fill - design.knee) / (1.0 - design.knee) * 8), 0, 8))
    if step >= 8:
        return 0.0
    level = threshold * 10 ** (design.level_db * step / 8 / 20)
    scale = max(0.0, (magnitude - level) / (magnitude - threshold))
    cap = fraction_that_fits(room, predicted, FINE_STEPS)
    steps = [s for s in FINE_STEPS if s <= scale]
    scale = steps[0] if steps else 0.0
    return min(scale, cap)


def run_float(frame, thresholds_db, design, first=0):
    x = frame.bus["x"].reshape(-1).astype(complex)
    x0 = frame.bus["x0"].reshape(-1).astype(complex)
    raw = (x.copy(), x0.copy())
    earlier = None
    stats = []
    for stage in range(2):
        threshold = threshold_word(frame.rms, thresholds_db[stage])
        length = 8 if stage == 0 else design.second_len
        x, x0, own, counts = run_stage(stage, frame, design, x, x0, earlier, threshold, length, raw, first)
        earlier = own if earlier is None else earlier + own
        stats.append(counts)
    return x, earlier, stats


# Clip and filter reference

def clip_and_filter(frame, level_db, iterations=4):
    """Clip to the level and keep only the clipping noise inside the carriers' occupied bands."""
    x = frame.bus["x"].reshape(-1).astype(complex)
    frequencies = np.fft.fftfreq(len(x), 1.0 / OUTPUT_RATE)
    mask = np.zeros(len(x), dtype=bool)
    for index, carrier in enumerate(frame.carriers):
        centre = word_frequency(frame.config.carriers[index].freq)
        mask |= np.abs(frequencies - centre) <= carrier.occupied_hz / 2
    level = frame.rms * 10 ** (level_db / 20)
    y = x.copy()
    for _ in range(iterations):
        magnitude = np.abs(y)
        over = magnitude > level
        noise = np.zeros_like(y)
        noise[over] = y[over] * (1 - level / magnitude[over])
        y = y - np.fft.ifft(np.fft.fft(noise) * mask)
    return y


# Error breakdown

def gap_emission(frame, output):
    """Power of the cancellation outside every occupied band, relative to the composite, in dB."""
    x = frame.bus["x"].reshape(-1).astype(complex)
    frequencies = np.fft.fftfreq(len(x), 1.0 / OUTPUT_RATE)
    inside = np.zeros(len(x), dtype=bool)
    for index, carrier in enumerate(frame.carriers):
        centre = word_frequency(frame.config.carriers[index].freq)
        inside |= np.abs(frequencies - centre) <= carrier.occupied_hz / 2
    spectrum = np.abs(np.fft.fft(x - output[:len(x)])) ** 2
    return float(10 * np.log10(spectrum[~inside].sum() / np.sum(np.abs(np.fft.fft(x)) ** 2)))


def evm_after_drop(frame, output, symbols=14):
    """EVM of the dropped carrier over the symbols that follow the drop, against its new power."""
    index, symbol, step_db = EXTRA_PLANS[frame.name]["drop"]
    carrier = replace(frame.carriers[index])
    carrier.grid = carrier.grid.copy()
    carrier.grid[:, symbol:] *= 10 ** (step_db / 20)
    result = evm(output, carrier, frame.config.carriers[index].freq)
    window = result.per_symbol[symbol:symbol + symbols]
    after = np.mean(np.abs(carrier.grid[:, symbol:]) ** 2)
    return float(np.sqrt(np.mean(window ** 2) * np.mean(np.abs(carrier.grid) ** 2) / after))


def error_sources(frame, cancellation):
    """In-band error that each carrier's pulses leave in every carrier, as EVM in percent."""
    table = np.zeros((len(frame.carriers), len(frame.carriers)))
    for victim, carrier in enumerate(frame.carriers):
        freq = frame.config.carriers[victim].freq
        reference = frame.energy[victim].mean() / 2
        for source in range(len(frame.carriers)):
            error = downconvert(cancellation[source], carrier, freq)
            table[victim, source] = 100 * np.sqrt(np.mean(np.abs(error) ** 2) / reference)
    return table


# Runs

FRAMES = {}


def frame_for(plan, symbols):
    key = (plan, symbols)
    if key not in FRAMES:
        FRAMES[key] = build_frame(plan, symbols)
    return FRAMES[key]


def run_case(case):
    """One frame through one model; returns the case with its PAPR, EVMs and counts."""
    started = time.time()
    frame = frame_for(case["plan"], case["symbols"])
    design = Design(**case["design"])
    kind = case["model"]
    stats = []
    first = drop_sample(frame) if case["plan"] == "drop" else 0
    if kind == "bittrue":
        output = run_bittrue(frame, case["thresholds"], design)
    elif kind == "clip":
        output = clip_and_filter(frame, case["thresholds"][0], case.get("iterations", 4))
    else:
        output, cancellation, stats = run_float(frame, case["thresholds"], design, first)
    figure, evms = measure(output, frame)
    result = dict(case, papr=figure.papr_db, samples=figure.samples, evm=evms, stats=stats,
                  budgets=carrier_budgets(frame, design),
                  gap_dbc=gap_emission(frame, output), seconds=time.time() - started)
    if case["plan"] == "drop":
        result["after_drop"] = evm_after_drop(frame, output)
        result["evm"] = [result["after_drop"] if index == EXTRA_PLANS["drop"]["drop"][0] else value
                         for index, value in enumerate(evms)]
    if case.get("band"):
        reference = frame.bus["x"].reshape(-1)
        result["demod_evm"] = evms
        result["evm"] = [band_evm(output[:len(reference)], reference, carrier, frame.config.carriers[index].freq,
                                  np.mean(np.abs(carrier.samples) ** 2))
                         for index, carrier in enumerate(frame.carriers)]
    if case.get("sources") and kind == "float":
        result["sources"] = error_sources(frame, cancellation).tolist()
    print(f"{case['label']:>10} {case['plan']:>9} {kind:>7} {format_levels(case['thresholds'])}: "
          f"PAPR {figure.papr_db:.2f} dB over {figure.samples} samples, EVM "
          + ", ".join(f"{value:.2f}" for value in evms) + f" %, between carriers {result['gap_dbc']:.1f} dBc"
          + (f", carrier 1 after the drop {result['after_drop']:.2f}%" if "after_drop" in result else "")
          + f", {result['seconds']:.0f} s", flush=True)
    return result


def format_levels(levels):
    return "/".join(f"{level:.1f}" for level in levels)


BASE = Design()
LONG = dict(half=128, generators=16)
DESIGNS = {
    "present": BASE,
    "span128": replace(BASE, half=64),
    "span256": replace(BASE, **LONG),
    "frac": replace(BASE, fractional=True),
    "fine": replace(BASE, admission="fine"),
    "level": replace(BASE, admission="level"),
    "leak17": replace(BASE, leak=17),
    "merge3": replace(BASE, second_len=3),
    "frac-level": replace(BASE, fractional=True, admission="level"),
    "frac-level-17": replace(BASE, fractional=True, admission="level", leak=17, burst_fix=True),
    "all-256": replace(BASE, fractional=True, admission="level", leak=17, burst_fix=True, **LONG),
    "tune-1db": replace(BASE, fractional=True, admission="level", leak=17, burst_fix=True, level_db=1.0),
    "tune-room4": replace(BASE, fractional=True, admission="level", leak=17, burst_fix=True, room_shift=2,
                          knee=0.75),
    "tune-room4-1db": replace(BASE, fractional=True, admission="level", leak=17, burst_fix=True, room_shift=2,
                              knee=0.75, level_db=1.0),
    "proposed-room8": replace(BASE, half=64, fractional=True, admission="level", leak=17, burst_fix=True,
                              split="accounted"),
    "proposed": replace(BASE, half=64, fractional=True, admission="level", leak=17, burst_fix=True,
                        split="accounted", room_shift=2, knee=0.75),
}
DESIGNS["held"] = replace(BASE, burst_fix=True, bucket_cap=False, fast_shift=2)
DESIGNS["carried"] = replace(BASE, split="carried")
DESIGNS["gated"] = replace(BASE, burst_fix=True, bucket_cap=False, fast_shift=2, split="carried")
DESIGNS["gated-fast4"] = replace(DESIGNS["gated"], fast_shift=4)
DESIGNS["gated-hold4"] = replace(DESIGNS["gated"], room_shift=2)
DESIGNS["gated-hold4-fast4"] = replace(DESIGNS["gated"], room_shift=2, fast_shift=4)
DESIGNS["gated-hold256"] = replace(DESIGNS["gated"], room_shift=6)
DESIGNS["gated-hold512"] = replace(DESIGNS["gated"], room_shift=5)
OPEN_LEVELS = (7.0, 7.4, 7.8)
GATED_LEVELS = (6.6, 7.4, 7.8, 8.2)

# Designs run on each plan; fine fractions are run with the gate only
PLAN_DESIGNS = {
    "mixed": ("present", "span256", "frac", "fine", "level", "leak17", "merge3", "frac-level-17", "all-256",
              "proposed"),
    "single100": ("present", "span256", "frac", "level", "frac-level-17", "all-256", "proposed"),
    "adjacent": ("present", "span128", "span256", "frac-level-17", "all-256", "proposed"),
}
CLIP_LEVELS = (6.4, 6.8, 7.2, 7.6, 8.0)


def case(label, plan, symbols, model, design, thresholds, **extra):
    return dict(label=label, plan=plan, symbols=symbols, model=model, gate=design.gate,
                design=asdict(design), thresholds=tuple(thresholds), **extra)


def study_cases(plans, symbols, labels):
    cases = []
    for plan in plans:
        for label in PLAN_DESIGNS[plan]:
            design = DESIGNS[label]
            if labels and label not in labels:
                continue
            for level in OPEN_LEVELS if label != "fine" else ():
                cases.append(case(label, plan, symbols, "float", replace(design, gate=False), (level, level),
                                  sources=level == 7.4 and label in ("present", "span256")))
            for level in GATED_LEVELS:
                cases.append(case(label, plan, symbols, "float", design, (level, level)))
    return cases


def clip_cases(plans, symbols):
    return [case(f"clip{iterations}", plan, symbols, "clip", replace(BASE, gate=False), (level,),
                 iterations=iterations)
            for plan in plans for iterations in (1, 4, 8) for level in CLIP_LEVELS]


def bittrue_cases(plans, symbols):
    cases = []
    for plan in plans:
        for model in ("bittrue", "float"):
            cases.append(case("present", plan, symbols, model, BASE, (7.9, 7.9), check=True))
            opened = replace(BASE, budget=0.9) if model == "bittrue" else replace(BASE, gate=False)
            cases.append(case("present", plan, symbols, model, opened, (7.0, 7.0), check=True))
    return cases


def weight_cases(symbols, best):
    return [case(label, "uneven", symbols, "float", replace(best, weights=label), (level, level))
            for label in ("assumed", "meter") for level in (7.8, 8.2)]


def split_cases(symbols, best):
    """Group 0 at a budget of 1%, so that most of its parts are refused, and group 1 at 2.5% and 5%."""
    return [case(split, "mixed", symbols, "float",
                 replace(best, split=split, group0_budget=0.01, budget=budget), (7.4, 7.4), scenario="split")
            for budget in (0.025, 0.05) for split in ("present", "accounted")]


def drop_cases(symbols, best):
    """No cancellation before carrier 1 drops by 10 dB, then stage thresholds of 7.4 dB."""
    designs = {"present": BASE, "leak17": replace(BASE, leak=17),
               "leak17-fixed": replace(BASE, leak=17, burst_fix=True), "proposed": best}
    return [case(label, "drop", symbols, "float", design, (7.4, 7.4), scenario="drop")
            for label, design in designs.items()]


def gate_cases(symbols):
    """Present and fixed budget gate: PAPR within the budgets, the drop and the refused group."""
    cases = [case(label, "mixed", symbols, "float", DESIGNS[label], (level, level))
             for label in ("present", "gated") for level in GATED_LEVELS + (8.0,)]
    cases += [case(label, "drop", symbols, "float", DESIGNS[label], (7.4, 7.4), scenario="drop")
              for label in ("present", "held", "gated")]
    cases += [case(label, "mixed", symbols, "float",
                   replace(DESIGNS[label], group0_budget=0.01, budget=0.025), (7.4, 7.4), scenario="split")
              for label in ("present", "held", "carried", "gated")]
    return cases


def leak10_cases(symbols):
    """The default leak shift of 10: thresholds for 7.5 dB and the PAPR within the budgets."""
    designs = {"present-l10": replace(BASE, leak=10), "gated-l10": replace(DESIGNS["gated"], leak=10),
               "gated-l10-h1": replace(DESIGNS["gated"], leak=10, room_shift=1),
               "gated-l10-h13": replace(DESIGNS["gated"], leak=10, room_shift=1, later_room_shift=3),
               "gated-h35": replace(DESIGNS["gated"], later_room_shift=5)}
    return [case(label, "mixed", symbols, "float", design, (level, level))
            for label, design in designs.items() for level in (7.0, 7.5, 8.0, 8.2, 8.4)]


def leak10_extra_cases(symbols):
    """Thresholds above 8.0 dB for the designs at the default leak shift."""
    designs = {"present-l10": replace(BASE, leak=10), "gated-l10": replace(DESIGNS["gated"], leak=10),
               "gated-l10-h1": replace(DESIGNS["gated"], leak=10, room_shift=1)}
    return [case(label, "mixed", symbols, "float", design, (level, level))
            for label, design in designs.items() for level in (8.2, 8.4) if (label, level) != ("present-l10", 8.2)
            and (label, level) != ("gated-l10-h1", 8.2)]


def gate_tune_cases(symbols):
    """Which part of the fixed gate costs PAPR on plan mixed, near the best threshold."""
    return [case(label, "mixed", symbols, "float", DESIGNS[label], (level, level))
            for label in ("held", "carried", "gated-fast4", "gated-hold4", "gated-hold4-fast4")
            for level in (7.8, 8.0, 8.2)]


def hold_cases(symbols, labels):
    """Hold level at leak shift 14: an eighth of the allowance against 256 or 512 clocks of budget."""
    return [case(label, "mixed", symbols, "float", DESIGNS[label], (level, level))
            for label in ("gated", "gated-hold256", "gated-hold512") for level in (7.5, 7.8, 8.0, 8.2, 8.4)
            if not labels or label in labels]


def split_check_cases(symbols):
    """Group 1 at a 5% budget with group 0 at 1% or 5%. A fair split leaves group 1's cancellation alone."""
    return [case(label, "mixed", symbols, "float",
                 replace(DESIGNS[label], group0_budget=group0, budget=0.05), (7.4, 7.4), scenario="split")
            for label in ("present", "carried") for group0 in (0.01, 0.05)]


# Threshold sweep and uneven budgets in the bit-true model

SWEEP_LEVELS = tuple(round(6.6 + 0.2 * step, 1) for step in range(9))
SWEEP_RISE_DB = 0.1
ADJACENT_BUDGETS = ((0.05, 0.01), (0.01, 0.05))
ADJACENT_LEVELS = (7.0,)


def sweep_cases(symbols, levels=SWEEP_LEVELS):
    """Both thresholds swept together on plan mixed, every budget 2.5%."""
    return [case("sweep", "mixed", symbols, "bittrue", BASE, (level, level), scenario="sweep")
            for level in levels]


def adjacent_cases(symbols, levels=ADJACENT_LEVELS):
    """Plan adjacent with one group at 5% and the other at 1%, both ways round."""
    return [case(f"budgets {100 * first:.0f}/{100 * second:.0f}", "adjacent", symbols, "bittrue",
                 replace(BASE, group_budgets=(first, second)), (level, level), scenario="adjacent", band=True)
            for first, second in ADJACENT_BUDGETS for level in levels]


def budget_failures(result):
    """Carriers whose EVM is above their budget plus 0.3 points."""
    return [f"{result['label']} at {format_levels(result['thresholds'])} dB: carrier {index} EVM {value:.2f}% "
            f"above {100 * budget + EVM_MARGIN:.2f}%"
            for index, (value, budget) in enumerate(zip(result["evm"], result["budgets"]))
            if not value <= 100 * budget + EVM_MARGIN]


def check_sweep(results):
    """PAPR never more than 0.1 dB above that of any higher threshold, every EVM within its budget."""
    rows = sorted(results, key=lambda r: -r["thresholds"][0])
    failures = []
    lowest = None
    print(f"{'thresholds':>11} {'PAPR':>6} {'rise':>6}  EVM of carriers 0 to 3 (%)", flush=True)
    for row in rows:
        rise = 0.0 if lowest is None else row["papr"] - lowest
        print(f"{format_levels(row['thresholds']):>11} {row['papr']:6.2f} {rise:+6.2f}  "
              + ", ".join(f"{value:.2f}" for value in row["evm"]), flush=True)
        if rise > SWEEP_RISE_DB:
            failures.append(f"PAPR {row['papr']:.2f} dB at {format_levels(row['thresholds'])} dB, "
                            f"{rise:.2f} dB above the lowest PAPR of a higher threshold")
        failures += budget_failures(row)
        lowest = row["papr"] if lowest is None else min(lowest, row["papr"])
    within = [r for r in rows if not budget_failures(r)]
    if within:
        best = min(within, key=lambda r: r["papr"])
        print(f"PAPR within the budgets {best['papr']:.2f} dB at thresholds {format_levels(best['thresholds'])} "
              f"dB over {best['samples']} samples", flush=True)
    return failures


def check_adjacent(results):
    """Every carrier within its own budget plus 0.3 points, and both groups cancelling."""
    failures = []
    for result in results:
        print(f"{result['label']} at {format_levels(result['thresholds'])} dB: PAPR {result['papr']:.2f} dB, EVM in "
              "each band " + ", ".join(f"{value:.2f}% (budget {100 * budget:.0f}%)"
                                        for value, budget in zip(result["evm"], result["budgets"]))
              + ", demodulated " + ", ".join(f"{value:.2f}%" for value in result["demod_evm"]), flush=True)
        failures += budget_failures(result)
    return failures


# Saved credit after a power drop

LAG_CLOCKS = 28
SLOT_CLOCKS = 184_320
METER_DELAY = 4
CREDIT_ENERGY = 1 << 24
CREDIT_BETA = 1638


def exact_leak(value, shift, state, level):
    """Leak of value at the shift with the meter's remainder and carry, and the state of the next clock.

    The carry is lost where the meter itself (level) is zero. Works on ints and on int64 arrays.
    """
    remainder, carry = state
    mask = (1 << shift) - 1
    leak = (value >> shift) + np.where(level > 0, carry, 0)
    total = (remainder & mask) + (value & mask)
    return leak, (total & mask, total >> shift)


def scaled_meter(slow, fast, scale_shift):
    """Gate meter M: the slow meter, or the fast one on its scale with a quarter's margin where that is lower."""
    scaled = fast << scale_shift
    return np.minimum(slow, scaled + (scaled >> FAST_MARGIN_SHIFT))


@lru_cache(maxsize=None)
def drop_meters(leak, fast_leak, drops):
    """P(A - 4) and M(A - 3) for every clock A of a slot, one column per drop, as integer meters.

    The carrier's energy per clock is CREDIT_ENERGY until clock LAG_CLOCKS and the dropped energy after.
    """
    energies = np.rint(CREDIT_ENERGY * 10 ** (-np.asarray(drops, float) / 10)).astype(np.int64)
    slow = np.full(len(drops), CREDIT_ENERGY << leak, dtype=np.int64)
    fast = np.full(len(drops), CREDIT_ENERGY << fast_leak, dtype=np.int64)
    zero = np.zeros(len(drops), dtype=np.int64)
    slow_state = fast_state = (zero, zero)
    slows = np.empty((SLOT_CLOCKS, len(drops)), dtype=np.int64)
    gates = np.empty_like(slows)
    for clock in range(SLOT_CLOCKS):
        # Record the meters that the allowance of clock + METER_DELAY uses
        slows[clock] = slow
        gates[clock] = scaled_meter(slow, fast, leak - fast_leak) if fast_leak < leak else slow

        # Leak both meters exactly and feed them
        energy = energies if clock >= LAG_CLOCKS else CREDIT_ENERGY
        slow_lost, slow_state = exact_leak(slow, leak, slow_state, slow)
        fast_lost, fast_state = exact_leak(fast, fast_leak, fast_state, fast)
        slow = np.minimum(BUCKET_MAX, slow - slow_lost + energy)
        fast = np.minimum(BUCKET_MAX, fast - fast_lost + energy)

    # Hold the steady meters before the slot
    slows = np.concatenate([np.repeat(slows[:1], METER_DELAY, axis=0), slows[:-METER_DELAY]])
    gates = np.concatenate([np.repeat(gates[:1], METER_DELAY, axis=0), gates[:-METER_DELAY]])
    return slows, gates, energies


def limits(slow, gate, factor):
    """Allowance Z from the slow meter and leak cap U from the gate meter."""
    return (np.minimum(BUCKET_MAX, (slow * factor) >> ALLOWANCE_SHIFT),
            np.minimum(BUCKET_MAX, (gate * factor) >> ALLOWANCE_SHIFT))


class CappedBucket:
    """Bucket B of one stage with its exact leak, leak cap flag J, saved room G and hold level H."""

    def __init__(self, leak, hold, allowance, size):
        self.leak = leak
        self.hold = hold
        zero = np.zeros(size, dtype=np.int64)
        self.saved = allowance >> hold if hold is not None else allowance
        self.floor = allowance - self.saved
        self.value = self.floor.copy()
        self.capped = zero.astype(bool)
        self.state = (zero, zero)

    def step(self, allowance, cap):
        """Leak one clock, load J, G and H, and return the bucket held at its floor."""
        base = np.where(self.capped, cap, self.value)
        lost, self.state = exact_leak(base, self.leak, self.state, self.value)
        self.capped = (cap < self.value) & (self.value <= allowance + (allowance >> 3))
        held = self.floor
        self.floor = np.maximum(0, allowance - self.saved)
        self.saved = allowance >> self.hold if self.hold is not None else allowance
        self.value = np.maximum(np.minimum(BUCKET_MAX, self.value - lost), held)
        return self.value


def greedy_after_drop(leak, fast_shift, hold, drop_db, windows):
    """Cancellation energy over each window after a drop, per unit of allowed energy, for a greedy carrier.

    The carrier was quiet before the drop (bucket at its hold level) and from the drop on spends every unit
    of room at once. A hold of 0 leaves the bucket without a hold level.
    """
    fast_leak = max(leak - fast_shift, 0)
    slows, gates, energies = drop_meters(leak, fast_leak, (drop_db,))
    factor = CREDIT_BETA ** 2
    shift = None if hold == 0 else round(-np.log2(1.0 - hold))
    allowance, _ = limits(slows[0], gates[0], factor)
    bucket = CappedBucket(leak, shift, allowance, 1)
    spent = 0
    signal = 0.0
    results = {}
    for clock in range(max(windows)):
        allowance, cap = limits(slows[clock], gates[clock], factor)
        level = bucket.step(allowance, cap)
        room = np.maximum(allowance - level, 0)
        bucket.value = level + room
        spent += int(room[0])
        signal += float(energies[0]) * factor / 2 ** ALLOWANCE_SHIFT
        if clock + 1 in windows:
            results[clock + 1] = spent / signal
    return results


STAGE_SEEN_CLOCKS = 41
CREDIT_SHARES = (0.25, 0.5, 0.8, 1.0)
CREDIT_DROPS = (1.5, 2.0, 2.5, 3.0, 6.0, 10.0, 13.0, 17.0, 20.0)


def hold_shift(leak, active=False):
    """Shift of the saved room: an eighth of the allowance for an active carrier, and for a quiet one
    32 clocks of budget up to leak 11, doubling per step to 256 clocks at 14 and held there."""
    return 3 if active else max(3, min(6, leak - 5), leak - 8)


def greedy_two_stages(leak, shares, drops, fast_shift=2, charged=True, active=False):
    """EVM over one time constant and over a slot after a drop, both stages greedy, per share and drop.

    Time runs in the clocks of each stage's own copy of the samples, so both stages see the drop at
    clock LAG_CLOCKS. Stage 1 decides with stage 0's charge on the same peak, and the cross term of
    the two pulses, which add in amplitude, reaches its bucket STAGE_SEEN_CLOCKS later. The meters and
    buckets are integers at a carrier energy of CREDIT_ENERGY per clock before the drop and a budget of
    CREDIT_BETA, and the EVM is a multiple of that budget. Returns two arrays of shares x drops.

    With charged false, stage 1 decides before stage 0's charge counts, on a peak of its own, so it
    spends its room without the charge and the two pulses add in power.
    """
    fast_leak = max(leak - fast_shift, 0)
    slows, gates, energies = drop_meters(leak, fast_leak, tuple(drops))
    slows = np.tile(slows, (1, len(shares)))
    gates = np.tile(gates, (1, len(shares)))
    energies = np.tile(energies, len(shares))
    words = [min(0xFFFF, int(round(share * 65536))) for share in shares]
    first_factor = np.repeat([(CREDIT_BETA ** 2 * word) >> 16 for word in words], len(drops))
    second_factor = CREDIT_BETA ** 2
    unit = second_factor / 2 ** ALLOWANCE_SHIFT
    shift = hold_shift(leak, active)
    first = CappedBucket(leak, shift, limits(slows[0], gates[0], first_factor)[0], len(energies))
    second = CappedBucket(leak, shift, limits(slows[0], gates[0], second_factor)[0], len(energies))
    pending = np.zeros((STAGE_SEEN_CLOCKS + 1, len(energies)), dtype=np.int64)
    spent = np.zeros(len(energies))
    signal = np.zeros(len(energies))
    constant = None
    for clock in range(SLOT_CLOCKS):
        # Stage 0 spends its room, and stage 1 what is left after stage 0's charge
        allowance, cap = limits(slows[clock], gates[clock], first_factor)
        level = first.step(allowance, cap)
        room0 = np.maximum(allowance - level, 0)
        first.value = level + room0
        allowance, cap = limits(slows[clock], gates[clock], second_factor)
        level = second.step(allowance, cap)
        room1 = np.maximum(allowance - level - (room0 if charged else 0), 0)

        # Stage 1 measures the cross term later
        cross = np.rint(2.0 * np.sqrt(room0 * room1.astype(float))).astype(np.int64) if charged else 0
        pending[clock % (STAGE_SEEN_CLOCKS + 1)] = cross
        second.value = np.minimum(BUCKET_MAX, level + room0 + room1
                                  + pending[(clock + 1) % (STAGE_SEEN_CLOCKS + 1)])
        spent += room0 + room1 + cross
        signal += energies * unit
        if clock + 1 == 2 ** leak:
            constant = np.sqrt(spent / signal)
    shape = (len(shares), len(drops))
    slot = np.sqrt(spent / signal).reshape(shape)
    return (constant.reshape(shape) if constant is not None else None), slot


CREDIT_BUDGETS = (0.025, 0.05, 0.1)


def credit_run(task):
    leak, active, charged = task
    return greedy_two_stages(leak, CREDIT_SHARES, CREDIT_DROPS, charged=charged, active=active)


def credit_two_stages(jobs):
    """Worst EVM over a 0.5 ms slot after a drop, over the stage 0 shares and over a stage 1 that decides
    with or without stage 0's charge, for a quiet and an active carrier, and the largest drop up to which
    every drop of the grid stays within each budget plus 0.3 points, by leak shift."""
    leaks = (8, 10, 11, 12, 13, 14, 15, 16)
    tasks = [(leak, active, charged) for leak in leaks for active in (False, True) for charged in (True, False)]
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        runs = dict(zip(tasks, pool.map(credit_run, tasks)))
    rows = []
    for leak in leaks:
        for active in (False, True):
            constant, slot = runs[leak, active, True]
            _, uncharged = runs[leak, active, False]
            worst = np.maximum(slot, uncharged).max(axis=0)
            largest = {}
            for budget in CREDIT_BUDGETS:
                limit = 1 + EVM_MARGIN / (100 * budget)
                # Take the largest drop up to which every drop of the grid passes
                largest[budget] = 0.0
                for drop, value in zip(CREDIT_DROPS, worst):
                    if value > limit:
                        break
                    largest[budget] = drop
            at_constant = None if constant is None else float(constant[:, CREDIT_DROPS.index(10.0)].max())
            label = "active" if active else "quiet"
            rows.append(dict(leak=leak, carrier=label, worst=dict(zip(CREDIT_DROPS, worst.tolist())),
                             largest=largest, constant_10db=at_constant))
            print(f"leak {leak}, {label}, saved room shift {hold_shift(leak, active)}: over a slot "
                  + ", ".join(f"{drop:g} dB {value:.3f}" for drop, value in zip(CREDIT_DROPS, worst))
                  + "; largest drop " + ", ".join(f"{largest[budget]:g} dB at {100 * budget:g}%"
                                                  for budget in CREDIT_BUDGETS)
                  + ("" if at_constant is None else f"; over 2^leak clocks 10 dB {at_constant:.3f}"), flush=True)
    return rows


def credit_window_run(task):
    leak, fast_shift, hold, drop_db, windows = task
    return greedy_after_drop(leak, fast_shift, hold, drop_db, windows)


def credit_table(jobs, leak=14):
    """Worst EVM over a window after a drop, relative to the budget, for holds, fast shifts and drops."""
    windows = (2 ** leak, 4 * 2 ** leak, SLOT_CLOCKS)
    print(f"greedy carrier, leak shift {leak}, windows of {', '.join(map(str, windows))} clocks", flush=True)
    tasks = [(leak, fast_shift, hold, drop_db, windows)
             for drop_db in (3.0, 10.0, 13.0, 17.0, 20.0) for hold in (0.0, 0.75, 0.875, 0.9375)
             for fast_shift in (0, 1, 2, 4)
             if drop_db == 10.0 or (hold, fast_shift) in ((0.0, 0), (0.875, 2))]
    rows = []
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        for (_, fast_shift, hold, drop_db, _), results in zip(tasks, pool.map(credit_window_run, tasks)):
            ratios = [float(np.sqrt(results[window])) for window in windows]
            rows.append(dict(drop_db=drop_db, hold=hold, fast_shift=fast_shift, ratios=ratios))
            print(f"drop {drop_db:.0f} dB, hold {hold:.4f}, fast shift {fast_shift}: EVM over budget "
                  + ", ".join(f"{value:.3f}" for value in ratios), flush=True)
    return rows


def tune_cases(symbols):
    """Level rule with a smaller raise or a larger room, gated only."""
    return [case(label, plan, symbols, "float", DESIGNS[label], (level, level))
            for plan in ("single100", "mixed") for label in ("tune-1db", "tune-room4", "tune-room4-1db")
            for level in (6.6, 7.4, 7.8)]


def extra_cases(symbols):
    """Finer gated thresholds on plan mixed, span 128, and the span designs on plan adjacent."""
    cases = [case(label, "mixed", symbols, "float", DESIGNS[label], (8.0, 8.0))
             for label in PLAN_DESIGNS["mixed"] + ("span128",)]
    cases += [case("span128", "mixed", symbols, "float", replace(DESIGNS["span128"], gate=False), (level, level))
              for level in (7.4, 7.8)]
    cases += [case("span128", "mixed", symbols, "float", DESIGNS["span128"], (level, level))
              for level in (7.8, 8.2)]
    for label in ("present", "span128", "span256", "all-256", "proposed"):
        cases += [case(label, "adjacent", symbols, "float", replace(DESIGNS[label], gate=False), (level, level),
                       sources=level == 7.4)
                  for level in (7.4, 7.8)]
        cases.append(case(label, "adjacent", symbols, "float", DESIGNS[label], (8.0, 8.0)))
    return cases


def pulse_containment():
    """Share of each pulse's energy inside its carrier's occupied band, by span and bandwidth."""
    size = 1 << 16
    frequencies = np.fft.fftfreq(size, 1.0 / OUTPUT_RATE)
    for half in (32, 64, 128):
        shares = []
        for bandwidth in sorted(NRB_30KHZ):
            carrier = Carrier(bandwidth, "qpsk", 0.0, 0, 0)
            shape = pulse_shape(carrier, half=half)
            spectrum = np.abs(np.fft.fft(np.concatenate([shape[:0:-1], shape]), size)) ** 2
            inside = np.abs(frequencies) <= carrier.occupied_hz / 2
            shares.append(f"{bandwidth} MHz {100 * spectrum[inside].sum() / spectrum.sum():.1f}%")
        print(f"span {2 * half} samples: " + ", ".join(shares), flush=True)


def summarize(results):
    """EVM at the PAPR target with the gate open, and the PAPR reached within the budgets."""
    rows = []
    keys = sorted({(r["plan"], r["label"]) for r in results}, key=lambda key: key)
    for plan, label in keys:
        chosen = [r for r in results if r["plan"] == plan and r["label"] == label]
        opened = sorted((r for r in chosen if not r["gate"]), key=lambda r: r["papr"])
        gated = [r for r in chosen if r["gate"] or r["model"] == "clip"]
        row = dict(plan=plan, label=label, evm_at_target=None, papr_within=None, evm_within=None)
        if len(opened) >= 2:
            paprs = np.array([r["papr"] for r in opened])
            worst = np.array([max(r["evm"]) for r in opened])
            if paprs[0] <= PAPR_TARGET_DB <= paprs[-1]:
                row["evm_at_target"] = float(np.interp(PAPR_TARGET_DB, paprs, worst))
        limit = 100 * Design().budget + EVM_MARGIN
        within = [r for r in gated if max(r["evm"]) <= limit]
        if within:
            best = min(within, key=lambda r: r["papr"])
            row["papr_within"] = best["papr"]
            row["evm_within"] = max(best["evm"])
            row["thresholds"] = best["thresholds"]
            row["threshold"] = best["thresholds"][0]
        lowest = [r for r in gated if r["thresholds"][0] == min(GATED_LEVELS)]
        if lowest:
            row["papr_lowest"] = lowest[0]["papr"]
        gaps = [r["gap_dbc"] for r in opened if r["thresholds"][0] == 7.4]
        row["gap_dbc"] = gaps[0] if gaps else None
        rows.append(row)
        print(f"{plan:>9} {label:>10}: worst EVM at {PAPR_TARGET_DB} dB with the gate open "
              + (f"{row['evm_at_target']:.2f}%" if row["evm_at_target"] is not None else "not bracketed")
              + ", PAPR within the budgets "
              + (f"{row['papr_within']:.2f} dB (worst EVM {row['evm_within']:.2f}%, thresholds "
                 f"{row['threshold']:.1f} dB)"
                 if row["papr_within"] is not None else "none")
              + (f", PAPR at thresholds of {min(GATED_LEVELS)} dB {row['papr_lowest']:.2f} dB"
                 if "papr_lowest" in row else "")
              + (f", between carriers at 7.4 dB {row['gap_dbc']:.1f} dBc" if row["gap_dbc"] is not None else ""),
              flush=True)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("part", choices=("designs", "extra", "clip", "bittrue", "weights", "split", "drop",
                                         "pulses", "tune", "gate", "gatetune", "splitcheck", "leak10", "leak10extra",
                                         "hold", "credit", "sweep", "adjacent",
                                         "summary"))
    parser.add_argument("--plans", default="mixed,single100")
    parser.add_argument("--labels", default="")
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    parser.add_argument("--levels", default="", help="thresholds of parts sweep and adjacent, in dB")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--best", default="proposed", choices=sorted(DESIGNS))
    parser.add_argument("--out", default="build/cfr_study")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    plans = args.plans.split(",")
    labels = [label for label in args.labels.split(",") if label]
    levels = tuple(float(level) for level in args.levels.split(",") if level)

    if args.part == "pulses":
        pulse_containment()
        return

    if args.part == "credit":
        rows = credit_table(args.jobs)
        (out / "credit.json").write_text(json.dumps(rows, indent=1))
        rows = credit_two_stages(args.jobs)
        (out / "credit_two_stages.json").write_text(json.dumps(rows, indent=1, default=str))
        return

    if args.part == "summary":
        results = []
        for path in sorted(out.glob("*.jsonl")):
            results += [json.loads(line) for line in path.read_text().splitlines()]
        summarize([r for r in results if not r.get("check") and not r.get("scenario")])
        return

    best = DESIGNS[args.best]
    if args.part == "designs":
        cases = study_cases(plans, args.symbols, labels)
    elif args.part == "tune":
        cases = tune_cases(args.symbols)
    elif args.part == "gate":
        cases = gate_cases(args.symbols)
    elif args.part == "gatetune":
        cases = gate_tune_cases(args.symbols)
    elif args.part == "leak10":
        cases = leak10_cases(args.symbols)
    elif args.part == "leak10extra":
        cases = leak10_extra_cases(args.symbols)
    elif args.part == "hold":
        cases = hold_cases(args.symbols, labels)
    elif args.part == "sweep":
        cases = sweep_cases(args.symbols, levels or SWEEP_LEVELS)
    elif args.part == "adjacent":
        cases = adjacent_cases(args.symbols, levels or ADJACENT_LEVELS)
    elif args.part == "splitcheck":
        cases = split_check_cases(args.symbols)
    elif args.part == "extra":
        cases = extra_cases(args.symbols)
    elif args.part == "clip":
        cases = clip_cases(plans, args.symbols)
    elif args.part == "bittrue":
        cases = bittrue_cases(plans, args.symbols)
    elif args.part == "weights":
        cases = weight_cases(args.symbols, best)
    elif args.part == "split":
        cases = split_cases(args.symbols, best)
    else:
        cases = drop_cases(args.symbols, best)
    print(f"{len(cases)} runs of {args.part} on {', '.join(plans)}, {args.symbols} symbols, "
          f"{args.jobs} processes", flush=True)

    # Keep each process on one plan so that it builds the frame once
    cases.sort(key=lambda case: (case["plan"], case["model"]))
    name = args.part + ("-" + "-".join(labels) if labels else "") + "-" + "-".join(plans)
    results = []
    with ProcessPoolExecutor(max_workers=args.jobs) as pool, open(out / f"{name}.jsonl", "w") as log:
        for result in pool.map(run_case, cases, chunksize=max(1, len(cases) // (4 * args.jobs))):
            results.append(result)
            log.write(json.dumps(result, default=float) + "\n")
            log.flush()
    if args.part in ("designs", "clip", "weights"):
        summarize(results)

    # Fail the run on a broken rule
    checks = {"sweep": check_sweep, "adjacent": check_adjacent}
    if args.part in checks:
        failures = checks[args.part](results)
        for failure in failures:
            print(f"FAILED: {failure}", flush=True)
        if failures:
            raise SystemExit(f"{args.part}: {len(failures)} checks failed")
        print(f"{args.part}: every check passed", flush=True)


if __name__ == "__main__":
    main()
