"""Known channels for the alignment tolerances"""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np
from scipy import optimize, signal

from model import engine
from model.pa import PowerAmplifier, fractional_delay
from model.signals import nr_carrier
from tb.loop import Receiver, loop_amplifiers

CARRIER_RMS = 6000
RESOURCE_BLOCKS = 273
OVERSAMPLE = 6
SNR_DB = 30.0
BRANCHES = 4

# Run the chain on samples ahead of the capture, so the PA memory and the receiver filter are full
LEAD = 64

# Limits of the table "Alignment tolerances"
DELAY_TOLERANCE = 1 / 8
GAIN_TOLERANCE = 0.02
PHASE_TOLERANCE = 0.02
INVERSE_TOLERANCE = 2.0 ** -15


@lru_cache(maxsize=None)
def carrier(length, seed, kind):
    """NR-like carrier of length samples, at 122.88 Msps ("wide") or six times oversampled."""
    if kind == "wide":
        return nr_carrier(length, seed, rms=CARRIER_RMS, resource_blocks=RESOURCE_BLOCKS)
    base = nr_carrier(length // OVERSAMPLE + 64, seed, rms=CARRIER_RMS, resource_blocks=RESOURCE_BLOCKS)
    x = signal.resample_poly(base, OVERSAMPLE, 1)[16 * OVERSAMPLE:16 * OVERSAMPLE + length]
    x *= CARRIER_RMS / np.sqrt(np.mean(np.abs(x) ** 2))
    return np.clip(np.round(x.real), -32768, 32767) + 1j * np.clip(np.round(x.imag), -32768, 32767)


def delayed(x, delay, half_width=48, beta=10.0):
    """x(n - delay) in float64 from a long Kaiser-windowed sinc, zero where the filter runs off x."""
    whole = int(np.floor(delay))
    lags = np.arange(-half_width + 1, half_width + 1)
    taps = np.sinc(lags - (delay - whole)) * np.kaiser(len(lags), beta)
    full = np.convolve(np.asarray(x, dtype=np.complex128), taps)
    index = np.arange(len(x)) - whole + half_width - 1
    out = np.zeros(len(x), dtype=np.complex128)
    valid = (index >= 0) & (index < len(full))
    out[valid] = full[index[valid]]
    return out


def fit_channel(x, output, nominal, start, count):
    """Delay and complex gain of the least-squares fit output(m) = G x(m - delay) over a window."""
    target = output[start:start + count]

    def loss(delay):
        reference = delayed(x, delay)[start:start + count]
        return -abs(np.vdot(reference, target)) ** 2 / np.vdot(reference, reference).real

    # Search a grid of 1/32 sample, then refine around its best point
    grid = nominal + np.arange(-32, 33) / 32
    coarse = grid[int(np.argmin([loss(delay) for delay in grid]))]
    best = optimize.minimize_scalar(loss, bounds=(coarse - 1 / 32, coarse + 1 / 32), method="bounded",
                                    options={"xatol": 1e-6})
    reference = delayed(x, best.x)[start:start + count]
    return float(best.x), complex(np.vdot(reference, target) / np.vdot(reference, reference).real)


@lru_cache(maxsize=None)
def amplifier_fit(length, seed, kind, branch):
    """Delay and gain of the best linear fit to the PA of one branch alone."""
    x = carrier(LEAD + length, seed, kind)
    return fit_channel(x, loop_amplifiers(BRANCHES)[branch](x), 0.0, LEAD, length)


@dataclass(frozen=True)
class Channel:
    """Channel from the reference to the observation. delay is that of the whole chain, PA included."""
    delay: float
    gain: float = 0.7
    phase: float = 1.1
    branch: int = 3
    snr_db: float = SNR_DB


@dataclass
class Capture:
    x: np.ndarray
    y: np.ndarray
    channel: Channel
    receiver_delay: float
    delay: float
    gain: complex
    clipped: int


def capture(length, channel, seed, kind="wide", settings=None):
    """PA-model capture whose chain has the channel's delay, with the true delay and gain fitted in float64.

    The receiver delay is the channel delay less the PA's own, so the fractions
    under test are those of the whole chain. The fit runs on the noise-free
    receiver output over the samples that the alignment window reads.
    """
    settings = settings or engine.Settings()
    x = carrier(LEAD + length, seed, kind)
    amplifier_delay, _ = amplifier_fit(length, seed, kind, channel.branch)
    receiver_delay = channel.delay - amplifier_delay
    u = loop_amplifiers(BRANCHES)[channel.branch](x)

    # Fit the noise-free chain over the alignment window
    clean = signal.lfilter(Receiver(delay=receiver_delay, gain=channel.gain, phase=channel.phase).taps, [1.0], u)
    window = min(2048, engine.usable_count(length, settings))
    start = LEAD + 3 + int(round(channel.delay))
    delay, gain = fit_channel(x, clean, channel.delay, start, window)

    # Add noise at the channel's SNR and convert
    noise_rms = np.sqrt(np.mean(np.abs(clean[start:start + window]) ** 2)) / 10 ** (channel.snr_db / 20)
    y = Receiver(delay=receiver_delay, gain=channel.gain, phase=channel.phase, noise_rms=noise_rms, seed=seed)(u)
    clipped = int(np.count_nonzero((np.abs(y.real) >= 32767) | (np.abs(y.imag) >= 32767)))
    return Capture(x[LEAD:], y[LEAD:], channel, receiver_delay, delay, gain, clipped)


def observation_fit(x, delay, gain, phase, settings):
    """Fitted delay and gain of the PA and observation models that engine_bench.pa_capture uses."""
    clean = fractional_delay(PowerAmplifier()(x), delay) * gain * np.exp(1j * phase)
    window = min(2048, engine.usable_count(len(x), settings))
    return fit_channel(x, clean, delay, 3 + int(round(delay)), window)


@dataclass
class Found:
    """Alignment result in the units of the tolerances."""
    outcome: int
    delay_eighths: int
    inverse: complex
    gi: int
    gq: int
    shift: int

    @property
    def lag(self):
        return (self.delay_eighths + 4) // 8


def found_from_model(result):
    return Found(result.outcome, result.delay_eighths, complex(float(result.inv_gain[0]), float(result.inv_gain[1])),
                 result.gi, result.gq, result.shift)


def tolerance_failures(found, true, true_gain, correlation, x_energy):
    """Summary line and the list of tolerances that the result misses.

    true and true_gain are the fitted delay and gain of the channel, and
    correlation and x_energy are C_p* and Ex of the same capture from the model.
    """
    delay = found.delay_eighths / 8
    gain = 1 / found.inverse if found.inverse else 0j
    failures = []

    # Check the integer and fractional delay
    nearest = int(np.floor(true + 0.5))
    allowed = {nearest}
    if abs(true - np.floor(true) - 0.5) <= 1 / 8:
        allowed = {int(np.floor(true)), int(np.floor(true)) + 1}
    if found.lag not in allowed:
        failures.append(f"integer delay {found.lag}, allowed {sorted(allowed)}")
    if abs(delay - true) > DELAY_TOLERANCE:
        failures.append(f"delay {delay:.3f} is {delay - true:+.4f} from {true:.4f}")

    # Check the gain and phase
    gain_error = abs(gain) / abs(true_gain) - 1
    phase_error = float(np.angle(gain / true_gain)) if gain else np.pi
    if abs(gain_error) > GAIN_TOLERANCE:
        failures.append(f"gain {abs(gain):.4f} is {100 * gain_error:+.2f}% from {abs(true_gain):.4f}")
    if abs(phase_error) > PHASE_TOLERANCE:
        failures.append(f"phase {np.angle(gain):+.4f} is {phase_error:+.4f} rad from {np.angle(true_gain):+.4f}")

    # Check the block floating-point inverse against float64
    inverse = x_energy / complex(correlation)
    scale = 2.0 ** -found.shift
    larger = max(abs(inverse.real), abs(inverse.imag))
    inverse_error = max(abs(found.gi * scale - inverse.real), abs(found.gq * scale - inverse.imag)) / larger
    if inverse_error > INVERSE_TOLERANCE:
        failures.append(f"gi, gq off 1/G by {inverse_error:.3g} of the larger part")

    summary = (f"true delay {true:.4f}, found {delay:.3f} "
               f"(error {delay - true:+.4f}), gain {abs(gain):.4f} against {abs(true_gain):.4f} "
               f"({100 * gain_error:+.2f}%), phase error {phase_error:+.4f} rad, "
               f"inverse error {inverse_error / INVERSE_TOLERANCE:.3f} of the limit")
    return summary, failures


def squared_correlation(x, y, lag, window):
    """|sum conj(x(n)) y(n + lag)|^2 / (Ex Ey) over the alignment window, in float64."""
    a = np.asarray(x[3:3 + window], dtype=np.complex128)
    b = np.asarray(y[3 + lag:3 + lag + window], dtype=np.complex128)
    return abs(np.vdot(a, b)) ** 2 / (np.vdot(a, a).real * np.vdot(b, b).real)
