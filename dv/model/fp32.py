"""Engine single precision arithmetic"""

from fractions import Fraction

import numpy as np

TINY = 2.0 ** -126
NAN_BITS = 0x7FC00000
ZERO = np.float32(0.0)


def flush(value):
    """Replace a subnormal by zero of its sign."""
    value = np.asarray(value, dtype=np.float32)
    return np.where(np.abs(value) < TINY, np.copysign(ZERO, value), value)


def from_bits(word):
    return flush(np.asarray(np.uint32(int(word) & 0xFFFFFFFF)).view(np.float32))


def to_bits(value):
    value = np.float32(value)
    if np.isnan(value):
        return NAN_BITS
    return int(np.asarray(value).view(np.uint32))


def from_int(number):
    """Round an integer once to nearest even."""
    number = int(number)
    if abs(number) < (1 << 53):
        return np.float32(float(number))
    sign = -1 if number < 0 else 1
    magnitude = abs(number)
    shift = magnitude.bit_length() - 24
    mantissa, rest = magnitude >> shift, magnitude & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and mantissa & 1):
        mantissa += 1
    return np.float32(sign * float(mantissa << shift))


def add(a, b):
    with np.errstate(all="ignore"):
        return flush(flush(a) + flush(b))


def sub(a, b):
    with np.errstate(all="ignore"):
        return flush(flush(a) - flush(b))


def mul(a, b):
    with np.errstate(all="ignore"):
        return flush(flush(a) * flush(b))


def neg(a):
    return np.negative(flush(a))


def scale(value, shift):
    """Multiply by 2^-shift through the exponent, flushing a result below 2^-126."""
    value = flush(value).astype(np.float64)
    with np.errstate(all="ignore"):
        result = np.ldexp(value, -np.asarray(shift))
    result = np.where(np.abs(result) < TINY, np.copysign(0.0, result), result)
    with np.errstate(all="ignore"):
        return result.astype(np.float32)


def finite(value):
    return bool(np.all(np.isfinite(flush(value))))


# Complex values are (re, im) pairs of float32 arrays
def cadd(a, b):
    return add(a[0], b[0]), add(a[1], b[1])


def csub(a, b):
    return sub(a[0], b[0]), sub(a[1], b[1])


def cmul(a, b):
    return (sub(mul(a[0], b[0]), mul(a[1], b[1])),
            add(mul(a[0], b[1]), mul(a[1], b[0])))


def cconj_mul(a, b):
    return (add(mul(a[0], b[0]), mul(a[1], b[1])),
            sub(mul(a[0], b[1]), mul(a[1], b[0])))


def cscale(a, factor):
    return mul(a[0], factor), mul(a[1], factor)


def cfinite(a):
    return finite(a[0]) and finite(a[1])


def cbits(a):
    """Pack as sdf_pkg::cfp32_t, real part in the lower word."""
    return to_bits(a[0]) | (to_bits(a[1]) << 32)


def from_cbits(word):
    return from_bits(word & 0xFFFFFFFF), from_bits(word >> 32)


def cfrom_int(re, im):
    return from_int(re), from_int(im)


def to_complex(a):
    return complex(float(a[0]), float(a[1]))


# Build the seed tables
def _round_away(value):
    return int(value + Fraction(1, 2)) if value >= 0 else -int(-value + Fraction(1, 2))


def _recip_seed(index):
    return _round_away(Fraction(4096) / (1 + Fraction(2 * index + 1, 256)))


def _rsqrt_seed(index, odd):
    # Find the integer nearest 4096 / sqrt(c) exactly by squaring
    c = (1 + odd) * (1 + Fraction(2 * index + 1, 128))
    guess = int(4096 / float(c) ** 0.5)
    for candidate in range(guess - 2, guess + 3):
        low = (Fraction(2 * candidate - 1, 2)) ** 2 * c
        high = (Fraction(2 * candidate + 1, 2)) ** 2 * c
        if low <= 4096 ** 2 < high:
            return candidate
    raise ValueError("rsqrt seed not found")


RECIP_SEED = [_recip_seed(index) for index in range(128)]
RSQRT_SEED = [[_rsqrt_seed(index, odd) for index in range(64)] for odd in (0, 1)]


def _fields(value):
    word = to_bits(value)
    return (word >> 23) & 0xFF, word & 0x7FFFFF


def recip(a):
    """Reciprocal of a positive normal value, seed and two Newton steps."""
    exponent, fraction = _fields(flush(a))
    e = exponent - 127
    m = np.asarray(np.uint32((127 << 23) | fraction)).view(np.float32)
    r = np.float32(RECIP_SEED[fraction >> 16] / 4096)
    two = np.float32(2.0)
    for _ in range(2):
        t = mul(m, r)
        t = sub(two, t)
        r = mul(r, t)
    return scale(r, e)


def rsqrt(d):
    """Reciprocal square root of a positive normal value, seed and two Newton steps."""
    exponent, fraction = _fields(flush(d))
    unbiased = exponent - 127
    e = unbiased >> 1
    odd = unbiased & 1
    m = np.asarray(np.uint32(((127 + odd) << 23) | fraction)).view(np.float32)
    y = np.float32(RSQRT_SEED[odd][fraction >> 17] / 4096)
    h = np.float32(m / np.float32(2))
    three_halves = np.float32(1.5)
    for _ in range(2):
        t = mul(y, y)
        t = mul(t, h)
        t = sub(three_halves, t)
        y = mul(y, t)
    return scale(y, e)
