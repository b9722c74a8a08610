"""NR-like carrier signals for the testbench"""

import numpy as np
from py3gpp import nrCarrierConfig, nrOFDMModulate, nrSymbolModulate

SAMPLE_RATE = 122.88e6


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
        grid = np.reshape(nrSymbolModulate(bits, modulation), (subcarriers, 14), order="F")
        slot = np.asarray(nrOFDMModulate(carrier=carrier, grid=grid, SampleRate=SAMPLE_RATE)[0])
        waveform = np.concatenate([waveform, slot])

    # Start inside the slot so the segment is not aligned to a symbol
    start = int(rng.integers(0, 4096))
    segment = waveform[start:start + length]
    segment = segment * (rms / np.sqrt(np.mean(np.abs(segment) ** 2)))
    real = np.clip(np.round(segment.real), -32768, 32767).astype(np.int64)
    imag = np.clip(np.round(segment.imag), -32768, 32767).astype(np.int64)
    return real + 1j * imag
