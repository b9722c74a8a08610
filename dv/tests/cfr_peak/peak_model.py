"""Bit-true reference of the CFR peak detector, written from its user guide."""

import math

LATENCY = 38
FRAC = 18
ONE = 1 << FRAC
HALF = 1 << (FRAC - 1)
POWER_BITS = 34
PULSE_LEN_MIN = 2
PULSE_LEN_MAX = 16
# Clocks from a sample's input clock to the clock whose threshold it uses
THRESHOLD_LEAD = 7

# Interpolator phases 1 to 3, taps x[n-3] .. x[n+4], scaled by 2**9
PHASE_COEF = {
    1: (-7, 25, -72, 452, 151, -52, 21, -6),
    2: (-9, 32, -85, 318, 318, -85, 32, -9),
    3: (-6, 21, -52, 151, 452, -72, 25, -7),
}


def seed(index):
    """Integer nearest to sqrt(2**41 / (2 * index + 1))."""
    value = math.isqrt((1 << 43) // (2 * index + 1))
    # refine to the exact nearest integer: largest r with (2r - 1)**2 * (2i + 1) <= 2**43
    r = value // 2 + 2
    while (2 * r - 1) ** 2 * (2 * index + 1) > (1 << 43):
        r -= 1
    return r


SEED = [seed(index) for index in range(64)]


def interpolate(samples):
    """Grid values u(m) for m = 0 .. 4 * len - 1 of complex integer samples; zero outside."""
    count = len(samples)

    def sample(n):
        return samples[n] if 0 <= n < count else (0, 0)

    grid = []
    for n in range(count):
        grid.append(sample(n))
        for phase in (1, 2, 3):
            acc_i = sum(c * sample(n + j - 3)[0] for j, c in enumerate(PHASE_COEF[phase]))
            acc_q = sum(c * sample(n + j - 3)[1] for j, c in enumerate(PHASE_COEF[phase]))
            grid.append(((acc_i + 256) >> 9, (acc_q + 256) >> 9))
    return grid


def rsqrt(power):
    """Reciprocal square root of the peak power: returns (y, e)."""
    zeros = POWER_BITS - power.bit_length()
    e = zeros // 2
    normal = power << (2 * e)
    index = normal >> (POWER_BITS - 6)
    mant = normal >> (POWER_BITS - 20)
    y = SEED[max(index, 16)]
    for _ in range(2):
        a = (y * y) >> FRAC
        b = (mant * a) >> FRAC
        c = ((3 << FRAC) - b) % (1 << 20)
        y = ((y * c) >> (FRAC + 1)) % (1 << 19)
    return y, e


def excess(value, power, threshold):
    y, e = rsqrt(power)
    t = (threshold * y) >> (16 - e)
    g = ONE - min(t, ONE)
    return tuple((component * g + HALF) >> FRAC for component in value)


def share(x, x0):
    dot = x0[0] * x[0] + x0[1] * x[1]
    energy = x[0] * x[0] + x[1] * x[1]
    if dot <= 0:
        return 0
    if dot >= energy:
        return ONE
    return (dot << FRAC) // energy


def threshold_at(threshold, clock):
    """Threshold input in a clock, from one value or a list by clock that holds its last value."""
    if isinstance(threshold, int):
        return threshold
    return threshold[min(clock, len(threshold) - 1)]


def detect(x, x0, threshold, pulse_len):
    """Peak records {sample index: (slot, owner, alpha0, alpha1)} for complex integer inputs.

    threshold is one value or a list of the threshold input by clock. Sample n uses the value
    of clock n // 2 + THRESHOLD_LEAD for both its qualification and its excess.
    """
    span = min(max(pulse_len, PULSE_LEN_MIN), PULSE_LEN_MAX)
    grid = interpolate(x)
    power = [i * i + q * q for i, q in grid]
    count = len(x)
    used = [threshold_at(threshold, n // 2 + THRESHOLD_LEAD) for n in range(count)]

    def grid_power(m):
        # Samples outside the input are zero, so the grid beyond the end is too
        return power[m] if 0 <= m < len(power) else (0 if m >= 0 else 0)

    def grid_value(m):
        return grid[m] if 0 <= m < len(grid) else (0, 0)

    # Candidates: best qualifying local maximum of each sample
    best = [0] * count
    value = [(0, 0)] * count
    for n in range(count):
        # A threshold of 0 or 65,535 turns the detector off for this sample
        if used[n] in (0, 0xFFFF):
            continue
        limit = used[n] * used[n]
        for m in range(4 * n - 2, 4 * n + 2):
            p = grid_power(m)
            if p > limit and p > grid_power(m - 1) and p >= grid_power(m + 1) and p > best[n]:
                best[n] = p
                value[n] = grid_value(m)

    records = {}
    for n in range(count):
        if best[n] == 0:
            continue
        keep = all(best[n] > (best[n - d] if n - d >= 0 else 0) for d in range(1, span + 1))
        keep = keep and all(best[n] >= (best[n + d] if n + d < count else 0)
                            for d in range(1, span + 1))
        if not keep:
            continue
        alpha = excess(value[n], best[n], used[n])
        if alpha == (0, 0):
            continue
        s0 = share(x[n], x0[n])
        alpha0 = tuple((component * s0 + HALF) >> FRAC for component in alpha)
        alpha1 = tuple(a - b for a, b in zip(alpha, alpha0))
        owner = 1 if s0 < HALF else 0
        records[n] = (n % 2, owner, alpha0, alpha1)
    return records
