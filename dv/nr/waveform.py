# NR-like carrier generation

import json
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from scipy import signal
from py3gpp import nrCarrierConfig, nrOFDMModulate

from model.signals import symbol_modulate

CARRIER_RATE = 122.88e6
OUTPUT_RATE = 737.28e6
INTERPOLATION = 6
SCS_KHZ = 30
NFFT = 4096
FULL_SCALE = 32767
CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"

# Transmission bandwidth configuration at 30 kHz subcarrier spacing (TS 38.101-1)
NRB_30KHZ = {10: 24, 15: 38, 20: 51, 25: 65, 30: 78, 40: 106, 50: 133, 60: 162,
             70: 189, 80: 217, 90: 245, 100: 273}

BITS_PER_SYMBOL = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8}


@dataclass
class Carrier:
    bandwidth_mhz: int
    modulation: str
    offset_mhz: float
    group: int
    seed: int
    power_db: float = 0.0
    grid: np.ndarray = field(default=None, repr=False)
    waveform: np.ndarray = field(default=None, repr=False)
    samples: np.ndarray = field(default=None, repr=False)
    cp_lengths: np.ndarray = field(default=None, repr=False)

    @property
    def nrb(self):
        return NRB_30KHZ[self.bandwidth_mhz]

    @property
    def subcarriers(self):
        return 12 * self.nrb

    @property
    def occupied_hz(self):
        return self.subcarriers * SCS_KHZ * 1e3

    @property
    def symbol_starts(self):
        """Index of each symbol's first useful sample, after its cyclic prefix."""
        lengths = self.cp_lengths + NFFT
        return np.cumsum(np.concatenate(([0], lengths[:-1]))) + self.cp_lengths


def modulate(carrier, symbols):
    """Fill the grid with random data on a fixed seed and OFDM-modulate it at 122.88 Msps."""
    rng = np.random.default_rng(carrier.seed)
    bits_per_symbol = BITS_PER_SYMBOL[carrier.modulation]
    count = carrier.subcarriers * symbols
    bits = rng.integers(0, 2, count * bits_per_symbol)
    points = symbol_modulate(bits, carrier.modulation)
    carrier.grid = points.reshape(symbols, carrier.subcarriers).T.copy()

    config = nrCarrierConfig(NSizeGrid=carrier.nrb, SubcarrierSpacing=SCS_KHZ)
    waveform, info = nrOFDMModulate(carrier=config, grid=carrier.grid.copy(),
                                    SampleRate=int(CARRIER_RATE))
    assert info["Nfft"] == NFFT
    carrier.cp_lengths = np.asarray(info["CyclicPrefixLengths"], dtype=int)
    carrier.waveform = waveform / np.sqrt(np.mean(np.abs(waveform) ** 2))
    return carrier


def quantize(waveform, rms):
    """Scale to the given RMS in LSB and round to 16-bit I and Q with saturation."""
    scaled = waveform * rms
    real = np.clip(np.round(scaled.real), -FULL_SCALE - 1, FULL_SCALE)
    imag = np.clip(np.round(scaled.imag), -FULL_SCALE - 1, FULL_SCALE)
    return (real + 1j * imag).astype(np.complex128)


def backoff_rms(backoff_db):
    return FULL_SCALE * 10 ** (-backoff_db / 20)


def load_plan(name, symbols=None, backoff_db=None):
    """Build the carriers of one plan from the case file, with their 16-bit input samples."""
    plans = json.loads((CASES / "nr_frames.json").read_text())
    plan = plans[name]
    symbols = symbols or plan["symbols"]
    backoff = plan["backoff_db"] if backoff_db is None else backoff_db
    carriers = []
    for spec in plan["carriers"]:
        carrier = modulate(Carrier(**spec), symbols)
        carrier.samples = quantize(carrier.waveform, backoff_rms(backoff - carrier.power_db))
        carriers.append(carrier)
    return carriers


def pack_iq(samples):
    """Pack complex samples into 32-bit {Q, I} words."""
    real = np.asarray(np.round(samples.real), dtype=np.int64) & 0xFFFF
    imag = np.asarray(np.round(samples.imag), dtype=np.int64) & 0xFFFF
    return (imag << 16) | real


def unpack_iq(words):
    words = np.asarray(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return real + 1j * imag


def interpolation_filter(factor=INTERPOLATION, taps_per_phase=64, beta=8.6):
    """Low-pass for ideal-looking interpolation: flat to 49.2 MHz, images down by about 80 dB."""
    taps = factor * taps_per_phase + 1
    return signal.firwin(taps, 1.0 / factor, window=("kaiser", beta)) * factor


def upsample(samples, factor=INTERPOLATION):
    """Interpolate by the factor with a linear-phase filter, delay removed."""
    taps = interpolation_filter(factor)
    delay = (len(taps) - 1) // 2
    padded = np.zeros(len(samples) * factor + len(taps), dtype=complex)
    padded[:len(samples) * factor:factor] = samples
    filtered = signal.lfilter(taps, 1.0, padded)
    return filtered[delay:delay + len(samples) * factor]


def nco_word(offset_hz, rate=OUTPUT_RATE, width=32):
    """Frequency word of a phase accumulator advancing once per output sample."""
    return int(round(offset_hz / rate * 2 ** width)) % (2 ** width)


def word_frequency(word, rate=OUTPUT_RATE, width=32):
    signed = word - 2 ** width if word >= 2 ** (width - 1) else word
    return signed / 2 ** width * rate


def composite(carriers, gains=None):
    """Ideal composite at 737.28 Msps: interpolate every carrier and shift it by its quantized NCO."""
    length = max(len(carrier.samples) for carrier in carriers) * INTERPOLATION
    total = np.zeros(length, dtype=complex)
    time = np.arange(length)
    for index, carrier in enumerate(carriers):
        gain = 1.0 if gains is None else gains[index]
        frequency = word_frequency(nco_word(carrier.offset_mhz * 1e6))
        shifted = upsample(carrier.samples) * np.exp(2j * np.pi * frequency / OUTPUT_RATE * time)
        total[:len(shifted)] += gain * shifted
    return total
