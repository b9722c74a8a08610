"""Fixed-point helpers"""

import numpy as np


def saturate(values, width):
    """Clamp to the signed range of width bits, a Python int for an int."""
    limit = 1 << (width - 1)
    if isinstance(values, int):
        return max(-limit, min(limit - 1, values))
    return np.clip(np.asarray(values, dtype=np.int64), -limit, limit - 1)


def to_signed(value, bits):
    """Two's complement reading of the low bits of an integer."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value
