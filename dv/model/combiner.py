"""Carrier combiner: acceptance, gain, interpolation, NCO, mixer, sums and meters"""

import numpy as np

from .config import NUM_CARRIERS
from .fixed import saturate
from .sincos import sincos

# Accepting handshake to the first output clock of the period
LATENCY = 19
FLUSH_CLOCKS = 22

HALFBAND = np.array([87, -243, 556, -1099, 1979, -3340, 5413, -8652, 14197, -26252, 82911], dtype=np.int64)
POLYPHASE = np.array([134, 932, 2258, 1805, -3697, -12613, -13766, 7359, 52457, 100892, 121956,
                      100892, 52457, 7359, -13766, -12613, -3697, 1805, 2258, 932, 134], dtype=np.int64)


def accept(samples, valid, enable=True):
    """Sample a_in of each cadence period and the underflow flags of an enabled carrier."""
    samples = np.asarray(samples, dtype=np.complex128)
    valid = np.asarray(valid, dtype=bool)
    if not enable:
        return np.zeros(len(samples), dtype=np.complex128), np.zeros(len(samples), dtype=bool)
    return np.where(valid, samples, 0), ~valid


def gain_stage(samples, gain):
    """a[m] = sat16((a_in * gain + 2**13) >> 14), I and Q alike; gain may vary per period."""
    samples = np.asarray(samples)
    gain = np.asarray(gain, dtype=np.int64)
    real = saturate((samples.real.astype(np.int64) * gain + (1 << 13)) >> 14, 16)
    imag = saturate((samples.imag.astype(np.int64) * gain + (1 << 13)) >> 14, 16)
    return real, imag


def halfband(part):
    """u[2m] and u[2m+1] from a[m], history of zeros."""
    part = np.asarray(part, dtype=np.int64)
    count = len(part)
    padded = np.concatenate([np.zeros(21, dtype=np.int64), part])
    even = np.zeros(count, dtype=np.int64)
    for i in range(11):
        even += HALFBAND[i] * (padded[21 - i:21 - i + count] + padded[i:i + count])
    even = (even + (1 << 16)) >> 17
    odd = padded[11:11 + count]
    out = np.empty(2 * count, dtype=np.int64)
    out[0::2] = even
    out[1::2] = odd
    return out


def polyphase(part):
    """y[3p+j] from u[p], history of zeros."""
    part = np.asarray(part, dtype=np.int64)
    count = len(part)
    padded = np.concatenate([np.zeros(6, dtype=np.int64), part])
    out = np.empty(3 * count, dtype=np.int64)
    for j in range(3):
        total = np.zeros(count, dtype=np.int64)
        for i in range(7):
            total += POLYPHASE[3 * i + j] * padded[6 - i:6 - i + count]
        out[j::3] = (total + (1 << 16)) >> 17
    return out


def schedule(initial, changes, length):
    """Per-index values from an initial value and (first index, value) changes."""
    values = np.full(length, int(initial), dtype=np.int64)
    for start, value in sorted(changes):
        values[max(start, 0):] = int(value)
    return values


def nco_phases(freq, phase0, clocks):
    """32-bit phases of samples 0 and 1 of every clock; freq is a word or one per clock."""
    freq = np.broadcast_to(np.asarray(freq, dtype=np.int64) % (1 << 32), (clocks,))
    steps = np.concatenate([[0], np.cumsum(2 * freq[:-1] % (1 << 32)) % (1 << 32)])
    sample0 = (int(phase0) + steps) % (1 << 32)
    sample1 = (sample0 + freq) % (1 << 32)
    return np.stack([sample0, sample1], axis=1)


def mix(y_i, y_q, phase16):
    cos, sin = sincos(phase16)
    z_i = (y_i * cos - y_q * sin + (1 << 14)) >> 15
    z_q = (y_i * sin + y_q * cos + (1 << 14)) >> 15
    return z_i, z_q


def carrier_chain(samples, gain):
    """Interpolated 737.28 Msps samples y (I, Q) of one carrier from its accepted samples."""
    a_i, a_q = gain_stage(samples, gain)
    return polyphase(halfband(a_i)), polyphase(halfband(a_q)), a_i, a_q


def group_powers(x, x0, window_log2, window_start):
    """Per window of the group meter: (last clock, power of group 0, power of group 1)."""
    width = min(max(window_log2, 1), 20)
    length = 1 << (width - 1)
    samples = np.asarray(x).reshape(-1)
    samples0 = np.asarray(x0).reshape(-1)
    rest = samples - samples0
    p0 = (samples0.real.astype(np.int64) ** 2 + samples0.imag.astype(np.int64) ** 2).reshape(-1, 2).sum(axis=1)
    p1 = (rest.real.astype(np.int64) ** 2 + rest.imag.astype(np.int64) ** 2).reshape(-1, 2).sum(axis=1)

    # Clocks before bus clock 0 carry zeros
    lead = -window_start if window_start < 0 else 0
    p0 = np.concatenate([np.zeros(lead, dtype=np.int64), p0[max(window_start, 0):]])
    p1 = np.concatenate([np.zeros(lead, dtype=np.int64), p1[max(window_start, 0):]])
    complete = len(p0) // length
    sums0 = p0[:complete * length].reshape(complete, length).sum(axis=1)
    sums1 = p1[:complete * length].reshape(complete, length).sum(axis=1)
    last = window_start + (np.arange(complete) + 1) * length - 1
    limit = (1 << 32) - 1
    return last, np.minimum(sums0 >> width, limit), np.minimum(sums1 >> width, limit)


def combine(inputs, config, phase0=None, window_start=None, retunes=None, gain_steps=None,
            group_steps=None):
    """Combiner bus for accepted samples of every carrier, one input period per entry.

    inputs[c] holds complex integer samples; a period whose carrier underflowed
    holds zero. Bus clock 0 is the output clock of period 0's first pair, LATENCY
    clocks after its accepting handshake. window_start is the bus clock at which
    the group power windows start (the first output clock after the flush); the
    group limit is applied only when it is given. retunes[c] lists (bus clock,
    freq) from which F changes, and gain_steps[c] lists (period, gain) from which
    the gain changes. group_steps[c] lists (period, group) likewise.
    """
    retunes = retunes or {}
    gain_steps = gain_steps or {}
    group_steps = group_steps or {}
    periods = max(len(s) for s in inputs)
    clocks = 3 * periods
    if phase0 is None:
        phase0 = [0] * NUM_CARRIERS
    bus = {
        "phase": np.zeros((NUM_CARRIERS, clocks, 2), dtype=np.int64),
        "energy": np.zeros((NUM_CARRIERS, clocks), dtype=np.int64),
        "enable": np.zeros((NUM_CARRIERS, clocks), dtype=bool),
        "group": np.zeros((NUM_CARRIERS, clocks), dtype=np.int64),
        "cancel": np.zeros((NUM_CARRIERS, clocks, 2), dtype=np.complex128),
    }

    # Carrier channels up to the mixer
    mixed = []
    powers = []
    for c in range(NUM_CARRIERS):
        settings = config.carriers[c]
        samples = np.zeros(periods, dtype=np.complex128)
        samples[:len(inputs[c])] = inputs[c]
        if not settings.enable:
            samples[:] = 0
        gains = schedule(settings.gain, gain_steps.get(c, ()), periods)
        y_i, y_q, a_i, a_q = carrier_chain(samples, gains)
        powers.append(a_i * a_i + a_q * a_q)
        phases = nco_phases(schedule(settings.freq, retunes.get(c, ()), clocks), phase0[c], clocks)
        bus["phase"][c] = phases >> 16
        z_i, z_q = mix(y_i, y_q, (phases >> 16).reshape(-1))
        mixed.append((z_i, z_q))
        bus["group"][c] = np.repeat(schedule(settings.group, group_steps.get(c, ()), periods), 3)

    # Gate, sum and apply the group limit until no new group trips
    removed = {}
    trips = []
    while True:
        total_i = np.zeros(2 * clocks, dtype=np.int64)
        total_q = np.zeros(2 * clocks, dtype=np.int64)
        zero_i = np.zeros(2 * clocks, dtype=np.int64)
        zero_q = np.zeros(2 * clocks, dtype=np.int64)
        for c in range(NUM_CARRIERS):
            settings = config.carriers[c]
            passed = np.full(clocks, bool(settings.enable))
            for group, start in removed.items():
                passed[max(start, 0):] &= bus["group"][c][max(start, 0):] != group
            mask = np.repeat(passed, 2)
            z_i = np.where(mask, mixed[c][0], 0)
            z_q = np.where(mask, mixed[c][1], 0)
            bus["enable"][c] = passed
            pair = (z_i * z_i + z_q * z_q).reshape(clocks, 2).sum(axis=1)
            bus["energy"][c] = np.minimum(pair >> 2, (1 << 32) - 1)
            total_i += z_i
            total_q += z_q
            in_zero = np.repeat(bus["group"][c] == 0, 2)
            zero_i += np.where(in_zero, z_i, 0)
            zero_q += np.where(in_zero, z_q, 0)
        x_i, x_q = saturate(total_i, 16), saturate(total_q, 16)
        x0_i, x0_q = saturate(zero_i, 16), saturate(zero_q, 16)
        x = (x_i + 1j * x_q).reshape(clocks, 2)
        x0 = (x0_i + 1j * x0_q).reshape(clocks, 2)
        if window_start is None:
            break
        limits = config.group_limit.limit
        last, power0, power1 = group_powers(x, x0, config.group_limit.window_log2, window_start)
        new_trip = None
        for group, power in ((0, power0), (1, power1)):
            if group in removed or not limits[group]:
                continue
            over = np.nonzero(power > limits[group])[0]
            if len(over) and (new_trip is None or last[over[0]] < new_trip[1]):
                new_trip = (group, int(last[over[0]]))
        if new_trip is None:
            break
        group, end = new_trip
        removed[group] = end + 8
        trips.append((end + 5, group))

    saturated = ((x_i != total_i) | (x_q != total_q) | (x0_i != zero_i) | (x0_q != zero_q))
    bus["x"] = x
    bus["x0"] = x0
    bus["sum_saturation"] = saturated.reshape(clocks, 2).any(axis=1)
    bus["carrier_sample_power"] = powers
    bus["group_trips"] = trips
    if window_start is not None:
        bus["group_windows"] = group_powers(x, x0, config.group_limit.window_log2, window_start)
    return bus


def carrier_power(sample_power, window):
    """Results of each complete window of 2**window periods, windows starting at period 0."""
    length = 1 << window
    complete = len(sample_power) // length
    sums = np.asarray(sample_power[:complete * length]).reshape(complete, length).sum(axis=1)
    return sums >> window
