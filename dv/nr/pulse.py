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


SPILL_POINTS = 4096


def table_response(table, frequency, one=1 << 14):
    """Real response of a symmetric pulse table at frequencies in Hz."""
    offsets = np.arange(-PULSE_HALF + 1, PULSE_HALF)
    taps = np.asarray(table, dtype=float)[np.abs(offsets)] / one
    return np.cos(2 * np.pi * np.outer(frequency, offsets) / OUTPUT_RATE) @ taps


def wrap_frequency(frequency):
    return (np.asarray(frequency) + OUTPUT_RATE / 2) % OUTPUT_RATE - OUTPUT_RATE / 2


def spill_energies(tables, frequencies, bandwidths):
    """(eta, xi) of every pair: carrier c's pulse energy in carrier d's occupied band and the bound of
    the cross term of both pulses there, Q6.10 rounded up.

    frequencies are the programmed carrier frequencies and bandwidths the occupied widths, both in Hz.
    """
    count = len(tables)
    grid = OUTPUT_RATE * np.arange(SPILL_POINTS) / SPILL_POINTS
    pairs = [[(0, 0)] * count for _ in range(count)]
    for target in range(count):
        inside = grid[np.abs(wrap_frequency(grid - frequencies[target])) <= bandwidths[target] / 2]
        own = np.abs(table_response(tables[target], wrap_frequency(inside - frequencies[target])))
        for source in range(count):
            if source == target:
                continue
            spill = table_response(tables[source], wrap_frequency(inside - frequencies[source]))
            eta = int(np.ceil(1024 * np.sum(spill ** 2) / SPILL_POINTS))
            xi = int(np.ceil(1024 * np.sum(np.abs(spill) * own) / SPILL_POINTS))
            pairs[source][target] = (eta, xi)
    return pairs
