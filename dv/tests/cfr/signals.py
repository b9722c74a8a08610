"""Carrier signals, pulse tables and peaks for the CFR stage tests."""

from dataclasses import dataclass

import numpy as np

from model.cfr_cancel import PeakRecord, StageBus
from model.cfr_peak import PEAK_LATENCY
from model.combiner import clock_energy
from model.config import PULSE_HALF, CarrierConfig

SAMPLE_RATE = 737.28e6


@dataclass
class CarrierPlan:
    offset_hz: float
    bandwidth_hz: float
    rms: float
    group: int
    enable: bool = True


def noise_band(rng, samples, bandwidth_hz):
    """Complex Gaussian noise of unit power limited to the band."""
    spectrum = rng.standard_normal(samples) + 1j * rng.standard_normal(samples)
    freqs = np.fft.fftfreq(samples, 1 / SAMPLE_RATE)
    spectrum[np.abs(freqs) > bandwidth_hz / 2] = 0
    signal = np.fft.ifft(spectrum)
    return signal / np.sqrt(np.mean(np.abs(signal) ** 2))


def make_inputs(plans, clocks, seed, gain_steps=None, disable_at=None):
    """Build the stage input of four carriers.

    gain_steps: {carrier: (clock, gain_db)} applies a power step at a clock.
    disable_at: {carrier: clock} clears the carrier's enable bit and signal from that clock.
    Returns the StageBus and the carrier signals (clocks x 2 complex ints).
    """
    rng = np.random.default_rng(seed)
    samples = 2 * clocks
    inputs = StageBus.zeros(clocks)
    carriers = []
    total = np.zeros(samples, complex)
    total0 = np.zeros(samples, complex)
    n = np.arange(samples)
    for index, plan in enumerate(plans):
        base = noise_band(rng, samples, plan.bandwidth_hz) * plan.rms
        if gain_steps and index in gain_steps:
            clock, gain_db = gain_steps[index]
            base[2 * clock:] *= 10 ** (gain_db / 20)
        freq = int(round(plan.offset_hz / SAMPLE_RATE * 2 ** 32)) & 0xFFFFFFFF
        accumulator = (int(rng.integers(0, 2 ** 32)) + n * freq) & 0xFFFFFFFF
        phase = accumulator >> 16
        signal = base * np.exp(2j * np.pi * accumulator / 2 ** 32)
        enable = np.full(clocks, 1 if plan.enable else 0)
        if disable_at and index in disable_at:
            enable[disable_at[index]:] = 0
        signal = signal * np.repeat(enable, 2)
        signal = np.round(signal.real) + 1j * np.round(signal.imag)
        carriers.append(signal.reshape(clocks, 2))
        total += signal
        if plan.group == 0:
            total0 += signal
        inputs.phase[:, index, :] = phase.reshape(clocks, 2)
        inputs.energy[:, index] = clock_energy(signal.real.astype(np.int64), signal.imag.astype(np.int64))
        inputs.enable[:, index] = enable
        inputs.group[:, index] = plan.group
    clip = lambda values: np.clip(values, -32768, 32767).astype(np.int64).reshape(clocks, 2)
    inputs.xi, inputs.xq = clip(total.real), clip(total.imag)
    inputs.x0i, inputs.x0q = clip(total0.real), clip(total0.imag)
    return inputs, carriers


def pulse_half(bandwidth_hz, main_lobe=None, beta=6.0):
    """Kaiser-windowed sinc, unity (16384) at the centre, entries 0 to 31."""
    offsets = np.arange(PULSE_HALF)
    if main_lobe is not None:
        cutoff = 1.0 / main_lobe
    else:
        cutoff = bandwidth_hz / SAMPLE_RATE
    window = np.kaiser(2 * PULSE_HALF - 1, beta)[PULSE_HALF - 1:]
    shape = np.sinc(cutoff * offsets) * window
    return np.clip(np.round(shape * 16384), -32768, 32767).astype(np.int64)


def pulse_energy(table_half):
    """eps in Q6.10, rounded."""
    values = np.asarray(table_half, float) / 16384
    return int(round(1024 * (values[0] ** 2 + 2 * np.sum(values[1:] ** 2))))


def carrier_settings(plans, tables, weights=None, budget=0x0666):
    settings = []
    for index, plan in enumerate(plans):
        members = [p for p in plans if p.group == plan.group]
        weight = weights[index] if weights is not None else int(round(32768 / len(members)))
        settings.append(CarrierConfig(cfr_weight=weight, evm_budget=budget, pulse_energy=pulse_energy(tables[index])))
    return settings


def find_peaks(inputs, threshold, spacing, first=80, last=None):
    """Qualifying local maxima of |x|, at most one per clock, with excess and group split.

    Returns {record clock: PeakRecord} with the record clock PEAK_LATENCY after the sample's clock.
    """
    clocks = len(inputs)
    last = clocks - 80 if last is None else last
    x = (inputs.xi + 1j * inputs.xq).reshape(-1)
    x0 = (inputs.x0i + 1j * inputs.x0q).reshape(-1)
    magnitude = np.abs(x)
    peaks = {}
    previous = -10 ** 9
    for n in range(2 * first, 2 * last):
        if magnitude[n] <= threshold:
            continue
        window = magnitude[max(n - spacing, 0):n + spacing + 1]
        if magnitude[n] < window.max() or n - previous <= spacing:
            continue
        previous = n
        p = x[n]
        alpha = p * (1 - threshold / abs(p))
        share0 = np.clip((x0[n] * np.conj(p)).real / abs(p) ** 2, 0, 1)
        alpha0 = alpha * share0
        alpha1 = alpha - alpha0
        owner = 0 if abs(alpha0) >= abs(alpha1) else 1
        clock = n // 2 + PEAK_LATENCY
        peaks[clock] = PeakRecord(clock=clock, slot=n % 2, owner=owner,
                            alpha=((int(round(alpha0.real)), int(round(alpha0.imag))),
                                   (int(round(alpha1.real)), int(round(alpha1.imag)))))
    return peaks


def evm(cancel, carrier, first, last):
    """Amplitude ratio of a carrier's cancellation to its signal over output clocks."""
    noise = np.sum(np.abs(cancel[first:last]) ** 2)
    power = np.sum(np.abs(carrier[first:last]) ** 2)
    return float(np.sqrt(noise / power)) if power > 0 else float("nan")
