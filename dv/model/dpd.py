"""DPD actuator, coefficient bank and power protection"""

import numpy as np

from .config import DPD_TERMS, LUT_ENTRIES

ACTUATOR_LATENCY = 21
PROTECT_LATENCY = 9
SWAP_CLOCKS = 65
SWAP_TO_ACTUATOR = 54
UNITY = 1 << 16


def isqrt(values):
    """Exact floor square root of non-negative integers below 2**62."""
    values = np.asarray(values, dtype=np.int64)
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    root = np.where(root * root > values, root - 1, root)
    root = np.where((root + 1) * (root + 1) <= values, root + 1, root)
    return root


def identity_lut():
    lut = np.zeros((DPD_TERMS, LUT_ENTRIES), dtype=np.complex128)
    lut[0, :] = UNITY
    return lut


def lut_gain(lut_term, amplitude):
    """Interpolated gain of one LUT for clamped amplitudes, I and Q parts."""
    clamped = np.minimum(amplitude, 32767)
    index = clamped >> 9
    fraction = clamped & 511
    upper = np.minimum(index + 1, LUT_ENTRIES - 1)
    entries_i = np.asarray(lut_term.real, dtype=np.int64)
    entries_q = np.asarray(lut_term.imag, dtype=np.int64)
    gain_i = (entries_i[index] * 512 + 256 + (entries_i[upper] - entries_i[index]) * fraction) >> 9
    gain_q = (entries_q[index] * 512 + 256 + (entries_q[upper] - entries_q[index]) * fraction) >> 9
    return gain_i, gain_q


def actuate(x, lut, lags):
    """u for samples x (complex integers, history of zeros); returns u and per-sample clamp flags."""
    x = np.asarray(x).reshape(-1)
    count = len(x)
    if lut is None:
        return x.copy(), np.zeros(count, dtype=bool)
    x_i = np.concatenate([np.zeros(3, dtype=np.int64), x.real.astype(np.int64)])
    x_q = np.concatenate([np.zeros(3, dtype=np.int64), x.imag.astype(np.int64)])
    amplitude = isqrt(x_i * x_i + x_q * x_q)
    total_i = np.zeros(count, dtype=np.int64)
    total_q = np.zeros(count, dtype=np.int64)
    for term in range(DPD_TERMS):
        memory, envelope = lags[term]
        gain_i, gain_q = lut_gain(lut[term], amplitude[3 - envelope:3 - envelope + count])
        sample_i = x_i[3 - memory:3 - memory + count]
        sample_q = x_q[3 - memory:3 - memory + count]
        total_i += sample_i * gain_i - sample_q * gain_q
        total_q += sample_i * gain_q + sample_q * gain_i
    rounded_i = (total_i + 32768) >> 16
    rounded_q = (total_q + 32768) >> 16
    clamped = (rounded_i < -32768) | (rounded_i > 32767) | (rounded_q < -32768) | (rounded_q > 32767)
    u = np.clip(rounded_i, -32768, 32767) + 1j * np.clip(rounded_q, -32768, 32767)
    return u, clamped


def ramp_gains(length, count):
    if length <= 1:
        return np.zeros(count, dtype=np.int64)
    step = UNITY // length
    r = np.arange(count)
    return np.where(r + 1 < length, UNITY - (r + 1) * step, 0)


class ProtectResult:
    def __init__(self, dac, trip_pair, mean_power, peak_power):
        self.dac = dac
        self.trip_pair = trip_pair
        self.mean_power = mean_power
        self.peak_power = peak_power


def protect(u, window_log2=10, mean_limit=0, peak_limit=0, ramp_len=64, window_start=0):
    """DAC samples for actuator output u, no trip_clear.

    window_start is the pair of u that starts a window; a negative value means the
    first window began that many pairs before u, on zero samples.
    """
    u = np.asarray(u).reshape(-1)
    width = min(max(window_log2, 1), 24)
    pairs_per_window = 1 << (width - 1)
    lead = (-window_start) % pairs_per_window if window_start < 0 else 0
    if window_start > 0:
        raise ValueError("windows must start at or before the first pair")
    u = np.concatenate([np.zeros(2 * lead), u])
    result = _protect(u, width, mean_limit, peak_limit, ramp_len)
    result.dac = result.dac[2 * lead:]
    if result.trip_pair is not None:
        result.trip_pair -= lead
    return result


def _protect(u, width, mean_limit, peak_limit, ramp_len):
    count = len(u)
    u_i = u.real.astype(np.int64)
    u_q = u.imag.astype(np.int64)
    power = u_i * u_i + u_q * u_q
    pair_power = power.reshape(-1, 2)
    pairs = len(pair_power)

    # Running window sums per pair
    pairs_per_window = 1 << (width - 1)
    window_index = np.arange(pairs) // pairs_per_window
    pair_sum = pair_power.sum(axis=1)
    running = np.cumsum(pair_sum)
    window_start = np.concatenate([[0], running])[window_index * pairs_per_window]
    in_window = running - window_start

    over = np.zeros(pairs, dtype=bool)
    if peak_limit:
        over |= (pair_power > peak_limit).any(axis=1)
    if mean_limit:
        over |= in_window > mean_limit * (1 << width)
    trips = np.nonzero(over)[0]
    trip_pair = int(trips[0]) if len(trips) else None

    gain = np.full(count, UNITY, dtype=np.int64)
    if trip_pair is not None:
        gain[2 * trip_pair:] = ramp_gains(ramp_len, count - 2 * trip_pair)
    dac = ((u_i * gain + 32768) >> 16) + 1j * ((u_q * gain + 32768) >> 16)

    # Results of every complete window
    complete = pairs // pairs_per_window
    sums = pair_sum[:complete * pairs_per_window].reshape(complete, pairs_per_window).sum(axis=1)
    mean_power = sums >> width
    peak_power = pair_power[:complete * pairs_per_window].reshape(complete, -1).max(axis=1) if complete else np.zeros(0, dtype=np.int64)
    return ProtectResult(dac, trip_pair, mean_power, peak_power)


class CoefBank:
    """Bank select, bypass and rollback copy of one branch, one command at a time."""

    def __init__(self):
        self.banks = [np.full((DPD_TERMS, LUT_ENTRIES), np.nan + 0j), np.full((DPD_TERMS, LUT_ENTRIES), np.nan + 0j)]
        self.active = 0
        self.bypass = True
        self.rollback_valid = False
        self.rollback_bypass = False
        self.copy = None

    @property
    def shadow(self):
        return 1 - self.active

    def write(self, term, entry, value):
        self.banks[self.shadow][term, entry] = value

    def load(self, lut):
        self.banks[self.shadow] = np.array(lut, dtype=np.complex128)

    def swap(self):
        if self.bypass:
            self.rollback_bypass = True
        else:
            self.copy = self.banks[self.active].copy()
            self.rollback_bypass = False
        self.rollback_valid = True
        self.bypass = False
        self.active = self.shadow

    def rollback(self):
        if not self.rollback_valid:
            return
        if self.rollback_bypass:
            self.bypass = True
        else:
            self.banks[self.shadow] = self.copy.copy()
            self.bypass = False
        self.active = self.shadow

    def lut(self):
        """The actuator's LUT set, None in bypass."""
        return None if self.bypass else self.banks[self.active]

    def status(self):
        return {"ACTIVE_BANK": self.active, "BYPASS": int(self.bypass),
                "ROLLBACK_VALID": int(self.rollback_valid), "ROLLBACK_BYPASS": int(self.rollback_bypass)}
