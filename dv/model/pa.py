"""Power amplifier and observation path"""

from dataclasses import dataclass

import numpy as np

FULL_SCALE = 32768.0


@dataclass
class PowerAmplifier:
    """Memory polynomial followed by Rapp compression with AM/PM."""
    # Memory polynomial coefficients a[k][m] of u(n - m) |u(n - m)|^(k - 1), k = 1, 3, 5
    taps: tuple = ((1.0, 0.08 - 0.03j, -0.02 + 0.01j),
                   (-0.12 + 0.05j, 0.03 - 0.02j, 0.0),
                   (0.02 - 0.01j, 0.0, 0.0))
    saturation: float = 0.9
    smoothness: float = 2.0
    phase_alpha: float = 0.25
    phase_beta: float = 1.0

    def __call__(self, x):
        u = np.asarray(x, dtype=np.complex128) / FULL_SCALE

        # Apply the memory polynomial
        out = np.zeros_like(u)
        for order_index, row in enumerate(self.taps):
            order = 2 * order_index + 1
            for lag, coefficient in enumerate(row):
                if coefficient == 0:
                    continue
                delayed = np.concatenate([np.zeros(lag, dtype=u.dtype), u[:len(u) - lag]])
                out += coefficient * delayed * np.abs(delayed) ** (order - 1)

        # Compress and rotate
        r = np.abs(out)
        gain = 1.0 / (1.0 + (r / self.saturation) ** (2 * self.smoothness)) ** (1 / (2 * self.smoothness))
        phase = self.phase_alpha * r ** 2 / (1.0 + self.phase_beta * r ** 2)
        return out * gain * np.exp(1j * phase) * FULL_SCALE


def fractional_delay(signal, delay, half_width=16):
    """Delay by a real number of samples with a Kaiser-windowed sinc."""
    signal = np.asarray(signal, dtype=np.complex128)
    whole = int(np.floor(delay))
    fraction = delay - whole
    lags = np.arange(-half_width + 1, half_width + 1)
    taps = np.sinc(lags - fraction) * np.kaiser(len(lags), 8.0)
    taps /= taps.sum()
    padded = np.concatenate([np.zeros(whole + half_width, dtype=np.complex128), signal,
                             np.zeros(half_width, dtype=np.complex128)])
    out = np.zeros(len(signal), dtype=np.complex128)
    for lag, tap in zip(lags, taps):
        # Add tap * signal(n - whole - lag)
        start = half_width - lag
        out += tap * padded[start:start + len(signal)]
    return out


@dataclass
class Observation:
    """Feedback receiver: delay, complex gain, noise and a 16-bit ADC."""
    delay: float = 10.3
    gain: float = 0.8
    phase: float = 0.6
    snr_db: float = 40.0
    seed: int = 1

    def __call__(self, signal):
        rng = np.random.default_rng(self.seed)
        y = fractional_delay(signal, self.delay) * self.gain * np.exp(1j * self.phase)
        power = np.mean(np.abs(y) ** 2)
        sigma = np.sqrt(power / 10 ** (self.snr_db / 10) / 2)
        y = y + sigma * (rng.standard_normal(len(y)) + 1j * rng.standard_normal(len(y)))
        real = np.clip(np.round(y.real), -32768, 32767)
        imag = np.clip(np.round(y.imag), -32768, 32767)
        return real + 1j * imag
