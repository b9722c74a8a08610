"""CFR peak detection: 4x interpolation, local maxima, merge, excess and split"""

import math
from dataclasses import dataclass

import numpy as np

PEAK_LATENCY = 38

# Clocks from a sample's input clock to the clock whose threshold it uses
THRESHOLD_LEAD = 7

INTERP = np.array([
    [-7, 25, -72, 452, 151, -52, 21, -6],
    [-9, 32, -85, 318, 318, -85, 32, -9],
    [-6, 21, -52, 151, 452, -72, 25, -7],
], dtype=np.int64)

SEED = [0] * 16 + [int(math.floor(math.sqrt(2 ** 41 / (2 * i + 1)) + 0.5)) for i in range(16, 64)]


@dataclass
class PeakRecord:
    """Peak record by record clock; alpha holds the group 0 and group 1 parts."""

    clock: int
    slot: int
    owner: int
    alpha: tuple

    def sample(self, peak_latency=PEAK_LATENCY):
        return 2 * (self.clock - peak_latency) + self.slot


def effective_length(pulse_len):
    return min(max(pulse_len, 2), 16)


def threshold_at(threshold, clock):
    """Threshold input in a clock, from one value or a list by clock that holds its last value."""
    if isinstance(threshold, (int, np.integer)):
        return int(threshold)
    return int(threshold[min(clock, len(threshold) - 1)])


def sample_thresholds(threshold, count):
    """Threshold used by each of count samples, zero where the detector is off."""
    if isinstance(threshold, (int, np.integer)):
        used = np.full(count, int(threshold), dtype=np.int64)
    else:
        clocks = np.minimum(np.arange(count) // 2 + THRESHOLD_LEAD, len(threshold) - 1)
        used = np.asarray(threshold, dtype=np.int64)[clocks]
    return np.where((used == 0) | (used >= 0xFFFF), 0, used)


def interpolate(samples):
    """Grid u(4n + k) for complex integer samples, shape (N, 4)."""
    samples = np.asarray(samples)
    count = len(samples)
    real = np.concatenate([np.zeros(3, dtype=np.int64), samples.real.astype(np.int64), np.zeros(4, dtype=np.int64)])
    imag = np.concatenate([np.zeros(3, dtype=np.int64), samples.imag.astype(np.int64), np.zeros(4, dtype=np.int64)])
    grid_i = np.zeros((count, 4), dtype=np.int64)
    grid_q = np.zeros((count, 4), dtype=np.int64)
    grid_i[:, 0] = samples.real.astype(np.int64)
    grid_q[:, 0] = samples.imag.astype(np.int64)
    for k in range(1, 4):
        total_i = np.zeros(count, dtype=np.int64)
        total_q = np.zeros(count, dtype=np.int64)
        for tap, j in enumerate(range(-3, 5)):
            total_i += INTERP[k - 1, tap] * real[3 + j:3 + j + count]
            total_q += INTERP[k - 1, tap] * imag[3 + j:3 + j + count]
        grid_i[:, k] = (total_i + 256) >> 9
        grid_q[:, k] = (total_q + 256) >> 9
    return grid_i.reshape(-1), grid_q.reshape(-1)


def candidates(samples, used):
    """M(n) and the interpolated value p(n) of each sample's candidate, for per-sample thresholds."""
    count = len(samples)
    grid_i, grid_q = interpolate(samples)
    power = grid_i * grid_i + grid_q * grid_q
    before = np.concatenate([[0], power[:-1]])
    after = np.concatenate([power[1:], [0]])

    # Grid point m belongs to sample (m + 2) // 4
    owner = np.minimum((np.arange(len(power)) + 2) // 4, count - 1)
    limit = used[owner] * used[owner]
    qualifying = (power > before) & (power >= after) & (power > limit) & (used[owner] > 0)

    # Owned points 4n-2 .. 4n+1, earliest wins a tie
    padded_power = np.concatenate([[0, 0], np.where(qualifying, power, 0), [0, 0]])
    owned = np.stack([padded_power[4 * np.arange(count) + 2 + offset] for offset in (-2, -1, 0, 1)], axis=1)
    best = np.argmax(owned, axis=1)
    best_power = owned[np.arange(count), best]
    point = 4 * np.arange(count) + best - 2
    point = np.clip(point, 0, len(grid_i) - 1)
    value = np.where(best_power > 0, grid_i[point] + 1j * grid_q[point], 0)
    return best_power, value


def merge(best_power, length):
    count = len(best_power)
    padded = np.concatenate([np.zeros(length, dtype=np.int64), best_power, np.zeros(length, dtype=np.int64)])
    centre = padded[length:length + count]
    keep = centre > 0
    for d in range(1, length + 1):
        keep &= centre > padded[length - d:length - d + count]
        keep &= centre >= padded[length + d:length + d + count]
    return np.nonzero(keep)[0]


def rsqrt(power):
    """Steps 1 to 3 of the excess: y and e for a power of up to 34 bits."""
    zeros = 34 - int(power).bit_length()
    exponent = zeros // 2
    normal = int(power) << (2 * exponent)
    index = normal >> 28
    mantissa = normal >> 14
    y = SEED[index]
    for _ in range(2):
        a = (y * y) >> 18
        b = (mantissa * a) >> 18
        c = (3 * 2 ** 18 - b) % (1 << 20)
        y = ((y * c) >> 19) % (1 << 19)
    return y, exponent


def excess(value, power, threshold):
    y, exponent = rsqrt(power)
    t = (threshold * y) >> (16 - exponent)
    g = (1 << 18) - min(t, 1 << 18)
    alpha_i = (int(value.real) * g + (1 << 17)) >> 18
    alpha_q = (int(value.imag) * g + (1 << 17)) >> 18
    return alpha_i, alpha_q


def split(alpha_i, alpha_q, sample, sample0, raw=None, raw0=None):
    """Group parts of the excess and the owner, from the raw composite and the cancellation so far.

    raw and raw0 default to sample and sample0, as in stage 0.
    """
    raw = sample if raw is None else raw
    raw0 = sample0 if raw0 is None else raw0
    r_i, r_q = int(raw.real), int(raw.imag)
    r0_i, r0_q = int(raw0.real), int(raw0.imag)
    total = r_i * r_i + r_q * r_q
    inphase = r0_i * r_i + r0_q * r_q
    if inphase <= 0:
        share = 0
    elif inphase >= total:
        share = 1 << 18
    else:
        share = (inphase << 18) // total

    # Charge group 0 its share of the whole cancellation, less what it has done
    done = (r_i - int(sample.real), r_q - int(sample.imag))
    done0 = (r0_i - int(sample0.real), r0_q - int(sample0.imag))
    alpha = (alpha_i, alpha_q)
    target = [(((part + k) * share + (1 << 17)) >> 18) - k0 for part, k, k0 in zip(alpha, done, done0)]

    # Clip each part between zero and the excess
    part0 = [min(max(value, 0), part) if part >= 0 else max(min(value, 0), part)
             for value, part in zip(target, alpha)]

    # Take the owner from the larger component of the excess
    component = 0 if abs(alpha_i) >= abs(alpha_q) else 1
    larger, wanted = alpha[component], target[component]
    owns0 = 2 * wanted >= larger if larger > 0 else 2 * wanted <= larger
    owner = 0 if owns0 else 1
    return owner, complex(part0[0], part0[1]), complex(alpha_i - part0[0], alpha_q - part0[1])


def detect(x, x0, threshold, pulse_len, raw_x=None, raw_x0=None):
    """Peak records for composite clocks x, x0 of shape (N, 2), clocked at the detector input.

    threshold is one value or a list of the threshold input by clock. Sample n uses
    the value of clock n // 2 + THRESHOLD_LEAD for its qualification and its excess.
    raw_x and raw_x0 are the raw composite of the same clocks, x and x0 when omitted.
    """
    samples = np.asarray(x).reshape(-1)
    samples0 = np.asarray(x0).reshape(-1)
    raw = samples if raw_x is None else np.asarray(raw_x).reshape(-1)
    raw0 = samples0 if raw_x0 is None else np.asarray(raw_x0).reshape(-1)
    used = sample_thresholds(threshold, len(samples))
    if not used.any():
        return []
    best_power, value = candidates(samples, used)
    records = []
    for n in merge(best_power, effective_length(pulse_len)):
        alpha_i, alpha_q = excess(value[n], int(best_power[n]), int(used[n]))
        if alpha_i == 0 and alpha_q == 0:
            continue
        owner, alpha0, alpha1 = split(alpha_i, alpha_q, samples[n], samples0[n], raw[n], raw0[n])
        records.append(PeakRecord(clock=int(n // 2) + PEAK_LATENCY, slot=int(n % 2), owner=owner,
                                  alpha=(alpha0, alpha1)))
    return records
