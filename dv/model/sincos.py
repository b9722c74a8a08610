"""Sine and cosine generator"""

import numpy as np

LATENCY = 4

_STEPS = np.arange(256)
SINE_TABLE = np.floor(131068 * np.sin(2 * np.pi * (64 * _STEPS + 32) / 65536) + 0.5).astype(np.int64)
COSINE_TABLE = np.floor(131068 * np.cos(2 * np.pi * (64 * _STEPS + 32) / 65536) + 0.5).astype(np.int64)


def compute_sincos(phase):
    """Cosine and sine of 16-bit phase words, full scale 32767, from the coarse table and the slope."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFF
    quadrant = phase >> 14
    step = (phase >> 6) & 0xFF
    offset = (phase & 0x3F) - 32

    # Correct the table values to the offset angle
    angle = 201 * offset
    sine_table = SINE_TABLE[step]
    cosine_table = COSINE_TABLE[step]
    sine_fine = sine_table + ((angle * cosine_table + (1 << 20)) >> 21)
    cosine_fine = cosine_table - ((angle * sine_table + (1 << 20)) >> 21)
    s = np.minimum((sine_fine + 2) >> 2, 32767)
    c = np.minimum((cosine_fine + 2) >> 2, 32767)

    # Rotate by the quadrant
    cos_out = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    sin_out = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    return cos_out, sin_out


_COSINE, _SINE = compute_sincos(np.arange(1 << 16))
_COSINE_LIST, _SINE_LIST = _COSINE.tolist(), _SINE.tolist()


def sincos(phase):
    """Cosine and sine of 16-bit phase words, full scale 32767."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFF
    return _COSINE[phase], _SINE[phase]


def cos_sin(phase):
    """Cosine and sine of one phase word as Python ints."""
    phase = int(phase) & 0xFFFF
    return _COSINE_LIST[phase], _SINE_LIST[phase]
