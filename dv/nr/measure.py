# PAPR and EVM measurement

from dataclasses import dataclass

import numpy as np
from scipy import signal

from .waveform import INTERPOLATION, NFFT, OUTPUT_RATE, nco_word, upsample, word_frequency


@dataclass
class Papr:
    papr_db: float
    samples: int
    probability: float
    low_db: float
    high_db: float

    @property
    def exceedances(self):
        return self.samples * self.probability

    def __str__(self):
        return (f"PAPR {self.papr_db:.2f} dB at CCDF {self.probability:g} over {self.samples} samples "
                f"({self.exceedances:.0f} expected above, order-statistic 95% range "
                f"{self.low_db:.2f} to {self.high_db:.2f} dB)")


def papr(samples, probability=1e-4):
    """Power level, relative to the mean, that a fraction `probability` of samples exceed.

    The range comes from the binomial spread of the count above the level, treating the
    samples as independent. Oversampled samples are correlated, so the true spread is wider.
    """
    power = np.abs(np.asarray(samples)) ** 2
    mean = power.mean()
    ordered = np.sort(power)
    count = len(ordered)
    expected = count * probability
    spread = 1.96 * np.sqrt(expected * (1 - probability))

    def level(above):
        rank = int(np.clip(round(count - above), 0, count - 1))
        return 10 * np.log10(ordered[rank] / mean)

    return Papr(level(expected), count, probability, level(expected + spread),
                level(max(expected - spread, 0.5)))


@dataclass
class Evm:
    percent: float
    per_symbol: np.ndarray
    gain: complex
    delay: int
    fractional_delay: float
    symbols: int

    def __str__(self):
        worst = max(self.per_symbol) if len(self.per_symbol) else float("nan")
        return (f"EVM {self.percent:.3f}% over {self.symbols} symbols (worst symbol {worst:.3f}%), "
                f"delay {self.delay} + {self.fractional_delay:+.3f} samples")


def channel_filter(carrier, taps=481, beta=8.6):
    """Low-pass at 737.28 Msps that passes the carrier's occupied band and stops its neighbours."""
    passband = carrier.occupied_hz / 2
    stopband = min(122.88e6 - passband, passband + 25e6)
    cutoff = (passband + stopband) / 2
    return signal.firwin(taps, cutoff, window=("kaiser", beta), fs=OUTPUT_RATE)


def find_delay(received, reference):
    """Integer lag of the reference inside the received signal by FFT cross-correlation."""
    size = 1 << int(np.ceil(np.log2(len(received) + len(reference))))
    correlation = np.fft.ifft(np.fft.fft(received, size) * np.conj(np.fft.fft(reference, size)))
    lag = int(np.argmax(np.abs(correlation[:len(received)])))
    return lag


def downconvert(output, carrier, frequency_word=None):
    """Mix the carrier to zero with its NCO frequency and filter it, delay removed."""
    word = nco_word(carrier.offset_mhz * 1e6) if frequency_word is None else frequency_word
    frequency = word_frequency(word)
    time = np.arange(len(output))
    mixed = np.asarray(output) * np.exp(-2j * np.pi * frequency / OUTPUT_RATE * time)
    taps = channel_filter(carrier)
    delay = (len(taps) - 1) // 2
    filtered = signal.lfilter(taps, 1.0, np.concatenate((mixed, np.zeros(delay))))
    return filtered[delay:]


def evm(output, carrier, frequency_word=None, skip_symbols=0, delay=None):
    """Demodulate one carrier from the 737.28 Msps output and compare it with its grid.

    The timing comes from the known input, the residual fractional delay from the phase slope
    across subcarriers, and one complex gain per carrier is removed before the comparison.
    The FFT window starts half a cyclic prefix early, so the channel filter's smear of the
    next symbol boundary stays out of it.
    """
    baseband = downconvert(output, carrier, frequency_word)
    if delay is None:
        delay = find_delay(baseband, upsample(carrier.samples))
    decimated = baseband[delay::INTERPOLATION]

    subcarriers = carrier.subcarriers
    first = (NFFT - subcarriers) // 2
    bins = np.arange(subcarriers) - subcarriers // 2
    received = []
    sent = []
    for index, (start, prefix) in enumerate(zip(carrier.symbol_starts, carrier.cp_lengths)):
        if index < skip_symbols:
            continue
        if start + NFFT > len(decimated):
            break
        advance = prefix // 2
        window = decimated[start - advance:start - advance + NFFT]
        spectrum = np.fft.fftshift(np.fft.fft(window))[first:first + subcarriers]
        received.append(spectrum * np.exp(2j * np.pi * bins * advance / NFFT))
        sent.append(carrier.grid[:, index])
    if not received:
        return Evm(float("nan"), np.array([]), 0j, delay, 0.0, 0)
    received = np.array(received)
    sent = np.array(sent)

    # Remove the residual delay
    # Refine the phase slope over growing bin spacings, because the spread of a
    # neighbouring-bin estimate alone would leave percent-level EVM at the band edges.
    response = received * np.conj(sent)
    slope = 0.0
    for spacing in (1, 32, 256):
        if spacing >= subcarriers:
            break
        rotated = response * np.exp(-1j * slope * bins)[None, :]
        product = rotated[:, spacing:] * np.conj(rotated[:, :-spacing])
        slope += np.angle(np.sum(product)) / spacing
    fractional = -slope * NFFT / (2 * np.pi) * INTERPOLATION
    received = received * np.exp(-1j * slope * bins)[None, :]

    # Equalize with one complex gain
    gain = np.sum(received * np.conj(sent)) / np.sum(np.abs(sent) ** 2)
    error = received / gain - sent
    reference_power = np.mean(np.abs(sent) ** 2)
    per_symbol = 100 * np.sqrt(np.mean(np.abs(error) ** 2, axis=1) / reference_power)
    total = 100 * np.sqrt(np.mean(np.abs(error) ** 2) / reference_power)
    return Evm(float(total), per_symbol, complex(gain), delay, float(fractional), len(sent))


def band_evm(output, reference, carrier, frequency_word, power):
    """EVM in percent that the difference of output and reference leaves in a carrier's occupied band.

    power is the carrier's own mean power per output sample. On carriers a few MHz apart the
    demodulating EVM above picks up the neighbours through its channel filter, so the error is
    taken against the signal before CFR instead.
    """
    error = np.asarray(reference, dtype=complex) - np.asarray(output, dtype=complex)
    spectrum = np.fft.fft(error)
    frequencies = np.fft.fftfreq(len(error), 1 / OUTPUT_RATE)
    centre = word_frequency(frequency_word)
    offset = (frequencies - centre + OUTPUT_RATE / 2) % OUTPUT_RATE - OUTPUT_RATE / 2
    inside = np.abs(offset) <= carrier.occupied_hz / 2
    noise = np.sum(np.abs(spectrum[inside]) ** 2) / len(error) ** 2
    return float(100 * np.sqrt(noise / power))
