"""NR-like carrier signals for the testbench"""

import numpy as np
from py3gpp import nrCarrierConfig, nrOFDMModulate

SAMPLE_RATE = 122.88e6

# Gray-mapped QAM of TS 38.211 section 5.1: bits per symbol and the power scale
QAM_ORDERS = {"qpsk": (2, 2), "16qam": (4, 10), "64qam": (6, 42), "256qam": (8, 170)}


def symbol_modulate(bits, modulation):
    """QAM symbols of a bit array, the values of py3gpp's nrSymbolModulate computed on whole arrays.

    nrSymbolModulate maps one symbol at a time in Python, which took most of the time of a
    carrier's generation.
    """
    per_symbol, power = QAM_ORDERS[modulation.lower()]
    signs = 1 - 2 * np.asarray(bits, dtype=np.int64).reshape(-1, per_symbol)

    # Nest the amplitude levels from the last bit pair outwards
    level_i = np.ones(len(signs), np.int64)
    level_q = np.ones(len(signs), np.int64)
    pairs = per_symbol // 2
    for pair in range(pairs - 1, 0, -1):
        level_i = (1 << (pairs - pair)) - signs[:, 2 * pair] * level_i
        level_q = (1 << (pairs - pair)) - signs[:, 2 * pair + 1] * level_q
    symbols = np.empty(len(signs), np.complex128)
    symbols.real = signs[:, 0] * level_i
    symbols.imag = signs[:, 1] * level_q
    return symbols / np.sqrt(power)


def nr_carrier(length, seed, rms=4000, resource_blocks=51, spacing=30, modulation="16QAM"):
    """Complex integer samples of one NR-like OFDM carrier at 122.88 Msps."""
    rng = np.random.default_rng(seed)
    carrier = nrCarrierConfig(NSizeGrid=resource_blocks, SubcarrierSpacing=spacing,
                              NSlot=int(rng.integers(0, 10)))
    subcarriers = resource_blocks * 12
    bits_per_symbol = {"QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}[modulation]
    waveform = np.zeros(0, dtype=np.complex128)
    while len(waveform) < length + 4096:
        bits = rng.integers(0, 2, subcarriers * 14 * bits_per_symbol)
        grid = np.reshape(symbol_modulate(bits, modulation), (subcarriers, 14), order="F")
        slot = np.asarray(nrOFDMModulate(carrier=carrier, grid=grid, SampleRate=SAMPLE_RATE)[0])
        waveform = np.concatenate([waveform, slot])

    # Start inside the slot so the segment is not aligned to a symbol
    start = int(rng.integers(0, 4096))
    segment = waveform[start:start + length]
    segment = segment * (rms / np.sqrt(np.mean(np.abs(segment) ** 2)))
    real = np.clip(np.round(segment.real), -32768, 32767).astype(np.int64)
    imag = np.clip(np.round(segment.imag), -32768, 32767).astype(np.int64)
    return real + 1j * imag
