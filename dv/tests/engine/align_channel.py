"""Known channels for the alignment tolerances"""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np
from scipy import optimize, signal

from model import engine
from model.signals import nr_carrier
from tb.loop import Receiver, loop_amplifiers

SAMPLE_RATE = 737.28e6
CARRIER_RATE = 122.88e6
CARRIER_RMS = 6000
SNR_DB = 30.0
BRANCHES = 4

# Carrier plans at the DAC rate, as (offset in Hz, resource blocks of 30 kHz) with equal powers
PLANS = {
    "single": ((0.0, 273),),
    "offset": ((170e6, 273),),
    "composite": ((-180e6, 273), (-70e6, 51), (40e6, 133), (170e6, 273)),
    "pair20": ((-100e6, 51), (100e6, 51)),
    "narrow20": ((-70e6, 51),),
    "far20": ((-200e6, 51), (200e6, 51)),
    "pair138": ((-138.24e6, 51), (138.24e6, 51)),
}

# Nominal carrier bandwidth in Hz for each resource block count
NOMINAL_BANDWIDTH = {51: 20e6, 133: 50e6, 273: 100e6}

# Run the chain on samples ahead of the capture, so the PA memory and the receiver filter are full
LEAD = 64

# Limits of the table "Alignment tolerances" and their conditions
DELAY_TOLERANCE = 1 / 8
LOWER_LAG_DELAY_TOLERANCE = 1 / 4
GAIN_TOLERANCE = 0.02
PHASE_TOLERANCE = 0.02
INVERSE_TOLERANCE = 2.0 ** -15
RMS_BANDWIDTH_MIN = 28e6
CARRIER_BANDWIDTH_MIN = 20e6
SIDE_PEAK_RATIO = 0.9
SIDE_PEAK_FIRST = 1.0
SIDE_PEAK_LAST = 4.5

# Side peaks within this lag are refused as ambiguous when they are not resolved
SIDE_PEAK_REFUSED = 4.0
WINDOW_SAMPLES = 2048
EDGE_MARGIN = 2
CORRELATION_MIN = 2 ** 31
SNR_MIN_DB = 30.0

# Delay error to expect outside the conditions, for example with a window below 2,048
SHORT_WINDOW_TOLERANCE = 3 / 16

# Delay limit of a plan that meets every condition but the RMS bandwidth
NARROW_DELAY_TOLERANCE = 1.25


@lru_cache(maxsize=None)
def carrier(length, seed, plan):
    """NR-like carriers of a plan at the DAC rate, as integers."""
    ratio = int(SAMPLE_RATE // CARRIER_RATE)
    n = np.arange(length)
    x = np.zeros(length, dtype=np.complex128)
    for index, (offset, resource_blocks) in enumerate(PLANS[plan]):
        base = nr_carrier(length // ratio + 64, seed + 16 * index, rms=8000, resource_blocks=resource_blocks)
        part = signal.resample_poly(base, ratio, 1)[16 * ratio:16 * ratio + length]
        x += part / np.sqrt(np.mean(np.abs(part) ** 2)) * np.exp(2j * np.pi * offset / SAMPLE_RATE * n)
    x *= CARRIER_RMS / np.sqrt(np.mean(np.abs(x) ** 2))
    return np.clip(np.round(x.real), -32768, 32767) + 1j * np.clip(np.round(x.imag), -32768, 32767)


def plan_bandwidth(plan):
    """RMS bandwidth about the centroid in Hz of a plan's carriers taken as flat, 30 kHz per subcarrier."""
    offsets = np.array([offset for offset, _ in PLANS[plan]])
    widths = np.array([12 * 30e3 * resource_blocks for _, resource_blocks in PLANS[plan]])
    return float(np.sqrt(np.mean(widths ** 2 / 12 + (offsets - offsets.mean()) ** 2)))


def plan_correlation(plan, lags):
    """Normalized autocorrelation magnitude |r(t)| of a plan's flat carriers."""
    lags = np.asarray(lags, dtype=np.float64)
    total = np.zeros(lags.shape, dtype=np.complex128)
    for offset, resource_blocks in PLANS[plan]:
        width = 12 * 30e3 * resource_blocks / SAMPLE_RATE
        total += np.exp(2j * np.pi * offset / SAMPLE_RATE * lags) * np.sinc(width * lags)
    return np.abs(total) / len(PLANS[plan])


def plan_side_peak(plan, last=SIDE_PEAK_LAST):
    """Largest local peak of |r(t)| at lags 1 to last."""
    lags = np.arange(int(SIDE_PEAK_FIRST * 64) - 1, int(last * 64) + 2) / 64
    magnitude = plan_correlation(plan, lags)
    peaks = (magnitude[1:-1] > magnitude[:-2]) & (magnitude[1:-1] >= magnitude[2:])
    return float(magnitude[1:-1][peaks].max()) if peaks.any() else 0.0


def spectrum_moments(x):
    """Power centroid in cycles per sample and RMS bandwidth about it in Hz."""
    power = np.abs(np.fft.fft(np.asarray(x, dtype=np.complex128))) ** 2
    frequencies = np.fft.fftfreq(len(power))
    centroid = float(np.sum(frequencies * power) / np.sum(power))
    spread = float(np.sqrt(np.sum((frequencies - centroid) ** 2 * power) / np.sum(power)))
    return centroid, spread * SAMPLE_RATE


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
def amplifier_fit(length, seed, plan, branch):
    """Delay and gain of the best linear fit to the PA of one branch alone."""
    x = carrier(LEAD + length, seed, plan)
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
    centroid: float
    bandwidth: float


def capture(length, channel, seed, plan="single", settings=None, noise_seed=None):
    """PA-model capture whose chain has the channel's delay, with the true delay and gain fitted in float64.

    The receiver delay is the channel delay less the PA's own, so the fractions
    under test are those of the whole chain. The fit runs on the noise-free
    receiver output over the samples that the alignment window reads.
    """
    settings = settings or engine.Settings()
    x = carrier(LEAD + length, seed, plan)
    amplifier_delay, _ = amplifier_fit(length, seed, plan, channel.branch)
    receiver_delay = channel.delay - amplifier_delay
    u = loop_amplifiers(BRANCHES)[channel.branch](x)

    # Fit the noise-free chain over the alignment window
    clean = signal.lfilter(Receiver(delay=receiver_delay, gain=channel.gain, phase=channel.phase).taps, [1.0], u)
    window = min(2048, engine.usable_count(length, settings))
    start = LEAD + 3 + int(round(channel.delay))
    delay, gain = fit_channel(x, clean, channel.delay, start, window)

    # Add noise at the channel's SNR and convert
    noise_rms = np.sqrt(np.mean(np.abs(clean[start:start + window]) ** 2)) / 10 ** (channel.snr_db / 20)
    y = Receiver(delay=receiver_delay, gain=channel.gain, phase=channel.phase, noise_rms=noise_rms,
                 seed=seed if noise_seed is None else noise_seed)(u)
    clipped = int(np.count_nonzero((np.abs(y.real) >= 32767) | (np.abs(y.imag) >= 32767)))
    centroid, bandwidth = spectrum_moments(x[LEAD + 3:LEAD + 3 + window])
    return Capture(x[LEAD:], y[LEAD:], channel, receiver_delay, delay, gain, clipped, centroid, bandwidth)


def narrow_plan(plan):
    """Whether a plan fails only the RMS bandwidth among the conditions that depend on the plan."""
    return plan_bandwidth(plan) < RMS_BANDWIDTH_MIN and not plan_failures(plan, bandwidth=False)


def refusable_plan(plan):
    """Whether a plan fails only the side-peak condition, with every side peak above the limit within 2.5 samples."""
    failures = plan_failures(plan)
    limit = SIDE_PEAK_RATIO * float(plan_correlation(plan, 0.5))
    near = plan_side_peak(plan, SIDE_PEAK_REFUSED)
    far = plan_side_peak(plan)
    return len(failures) == 1 and failures[0].startswith("side peak") and near > limit and far == near


def plan_failures(plan, bandwidth=True):
    """Conditions of the table "Alignment tolerances" on the nominal carrier plan that it does not meet."""
    failures = []
    if bandwidth and plan_bandwidth(plan) < RMS_BANDWIDTH_MIN:
        failures.append(f"RMS bandwidth {plan_bandwidth(plan) / 1e6:.1f} MHz")
    narrowest = min(NOMINAL_BANDWIDTH[resource_blocks] for _, resource_blocks in PLANS[plan])
    if narrowest < CARRIER_BANDWIDTH_MIN:
        failures.append(f"carrier of {narrowest / 1e6:.0f} MHz")
    side_peak, half = plan_side_peak(plan), float(plan_correlation(plan, 0.5))
    if side_peak > SIDE_PEAK_RATIO * half:
        failures.append(f"side peak {side_peak:.3f} of the autocorrelation against |r(1/2)| {half:.3f}")
    return failures


def condition_failures(data, plan, settings, bandwidth=True):
    """Conditions of the table "Alignment tolerances" that a capture does not meet.

    With bandwidth false, the RMS bandwidth is left out, as for the wider
    tolerance of narrow plans.
    """
    failures = []
    first = settings.lag_first
    last = first + 16 * settings.lag_blocks - 1
    window = min(2048, engine.usable_count(len(data.x), settings))
    if not first + EDGE_MARGIN <= data.delay <= last - EDGE_MARGIN:
        failures.append(f"true delay {data.delay:.3f} within {EDGE_MARGIN} samples of the range {first} to {last}")
    if window != WINDOW_SAMPLES:
        failures.append(f"window of {window} samples")
    if data.channel.snr_db < SNR_MIN_DB:
        failures.append(f"SNR {data.channel.snr_db} dB")
    lag = int(np.floor(data.delay + 0.5))
    x = np.asarray(data.x[3:3 + window], dtype=np.complex128)
    correlation = np.vdot(x, np.asarray(data.y[3 + lag:3 + lag + window], dtype=np.complex128))
    if max(abs(correlation.real), abs(correlation.imag)) < CORRELATION_MIN:
        failures.append(f"larger part of C({lag}) below 2^31")
    return failures + plan_failures(plan, bandwidth)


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


def tolerance_failures(found, true, true_gain, correlation, x_energy, centroid, plan, narrow=False):
    """Summary line and the list of tolerances that the result misses.

    true and true_gain are the fitted delay and gain of the channel, correlation
    and x_energy are C_p* and Ex of the same capture from the model, centroid
    is the power centroid of x in cycles per sample, and plan names the
    nominal carrier plan. With narrow set, the delay limit is that of a plan
    that fails only the RMS bandwidth, and the integer delay is not checked.
    """
    delay = found.delay_eighths / 8
    gain = 1 / found.inverse if found.inverse else 0j
    failures = []

    # Widen the delay and gain limits when D* is the lower integer of a fraction above one half
    lower_lag = found.lag == int(np.floor(true)) and true - np.floor(true) > 0.5
    delay_tolerance = LOWER_LAG_DELAY_TOLERANCE if lower_lag else DELAY_TOLERANCE
    if narrow:
        delay_tolerance = NARROW_DELAY_TOLERANCE
    gain_floor = 0.98 * float(plan_correlation(plan, 0.25)) - 1 if lower_lag else -GAIN_TOLERANCE

    # Check the integer and fractional delay
    nearest = int(np.floor(true + 0.5))
    allowed = {nearest}
    if abs(true - np.floor(true) - 0.5) <= 1 / 8:
        allowed = {int(np.floor(true)), int(np.floor(true)) + 1}
    if found.lag not in allowed and not narrow:
        failures.append(f"integer delay {found.lag}, allowed {sorted(allowed)}")
    if abs(delay - true) > delay_tolerance:
        failures.append(f"delay {delay:.3f} is {delay - true:+.4f} from {true:.4f}")

    # Check the gain and phase
    gain_error = abs(gain) / abs(true_gain) - 1
    allowance = 2 * np.pi * centroid * (delay - true)
    phase_error = float(np.angle(gain / true_gain * np.exp(-1j * allowance))) if gain else np.pi
    if not gain_floor <= gain_error <= GAIN_TOLERANCE:
        failures.append(f"gain {abs(gain):.4f} is {100 * gain_error:+.2f}% from {abs(true_gain):.4f}")
    if abs(phase_error) > PHASE_TOLERANCE:
        failures.append(f"phase {np.angle(gain):+.4f} is {phase_error:+.4f} rad from {np.angle(true_gain):+.4f} "
                        f"plus {allowance:+.4f}")

    # Check the block floating-point inverse against float64
    inverse = x_energy / complex(correlation)
    scale = 2.0 ** -found.shift
    larger = max(abs(inverse.real), abs(inverse.imag))
    inverse_error = max(abs(found.gi * scale - inverse.real), abs(found.gq * scale - inverse.imag)) / larger
    if inverse_error > INVERSE_TOLERANCE:
        failures.append(f"gi, gq off 1/G by {inverse_error:.3g} of the larger part")

    summary = (f"true delay {true:.4f}, found {delay:.3f}{' on the lower lag' if lower_lag else ''} "
               f"(error {delay - true:+.4f}), gain {abs(gain):.4f} against {abs(true_gain):.4f} "
               f"({100 * gain_error:+.2f}%), phase error {phase_error:+.4f} rad, "
               f"inverse error {inverse_error / INVERSE_TOLERANCE:.3f} of the limit")
    return summary, failures


def squared_correlation(x, y, lag, window):
    """|sum conj(x(n)) y(n + lag)|^2 / (Ex Ey) over the alignment window, in float64."""
    a = np.asarray(x[3:3 + window], dtype=np.complex128)
    b = np.asarray(y[3 + lag:3 + lag + window], dtype=np.complex128)
    return abs(np.vdot(a, b)) ** 2 / (np.vdot(a, a).real * np.vdot(b, b).real)
