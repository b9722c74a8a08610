# Cancellation pulse design

import numpy as np

from .waveform import OUTPUT_RATE

PULSE_HALF = 32


def pulse_shape(carrier, half=PULSE_HALF, beta=6.0):
    """Kaiser-windowed sinc filling the carrier's occupied band, unity at its centre.

    Entry k is the pulse at offsets +k and -k, so the full pulse has 2 * half - 1 taps.
    """
    offsets = np.arange(half)
    window = np.kaiser(2 * half - 1, beta)[half - 1:]
    return np.sinc(carrier.occupied_hz / OUTPUT_RATE * offsets) * window


def pulse_energy(shape):
    """Sum of squares over the whole symmetric pulse."""
    return shape[0] ** 2 + 2 * np.sum(shape[1:] ** 2)


def main_lobe(shape):
    """Samples from the centre to the first zero crossing of the pulse."""
    crossings = np.nonzero(shape <= 0)[0]
    return int(crossings[0]) if len(crossings) else len(shape)


def cfr_weights(carriers, shapes, powers=None):
    """Per-group weights that give every carrier of a group the same injected noise to power ratio.

    A carrier's noise for weight w is w^2 times its pulse energy, so w follows
    sqrt(power / energy), normalized to sum one over each group's enabled carriers.
    """
    powers = np.ones(len(carriers)) if powers is None else np.asarray(powers, dtype=float)
    raw = np.array([np.sqrt(power / pulse_energy(shape)) for power, shape in zip(powers, shapes)])
    weights = np.zeros(len(carriers))
    for group in (0, 1):
        members = [index for index, carrier in enumerate(carriers) if carrier.group == group]
        if members:
            weights[members] = raw[members] / raw[members].sum()
    return weights


def quantize_table(shape, one=1 << 14, width=16):
    """Round a pulse half to signed table entries with `one` as unity."""
    limit = (1 << (width - 1)) - 1
    return np.clip(np.round(shape * one), -limit - 1, limit).astype(int)
