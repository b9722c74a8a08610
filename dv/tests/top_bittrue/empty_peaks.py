# Stimulus of empty and real CFR peaks

import numpy as np

from model import cfr_peak, combiner
from model.cfr_cancel import coefficient
from model.config import BranchConfig, CfrStageConfig
from tests.top_bittrue.bittrue_tests import pulse_shape

THRESHOLD = 7900
WEIGHT = 0x2000
PERIODS = 900
LOBE_AMPLITUDE = 1000.0
REAL_EVERY = 5
REAL_GAIN = 1.3
QUIET_GAIN = 0.97

# Excess of an empty lobe, inside the band where both parts of the coefficient round to zero
EMPTY_EXCESS = 2.0

# Output samples from input sample n to its composite sample, 6 n + COMPOSITE_OFFSET
COMPOSITE_OFFSET = 73

# Group 1 keeps six generators, so group 0 gets two
GUARANTEE = (0, 6)

# Real-peak residuals may differ by this many LSBs between the two runs
RESIDUAL_TOLERANCE = 4


def quantize(values):
    return np.round(values.real) + 1j * np.round(values.imag)


def branch_config():
    """Four carriers of group 0 at weight 0x2000, both stages at one threshold, no budget limit."""
    config = BranchConfig()
    table, energy = pulse_shape()
    for settings in config.carriers:
        settings.enable = True
        settings.cfr_weight = WEIGHT
        settings.evm_budget = 0xFFFF
        settings.pulse = table
        settings.pulse_energy = energy
    config.cfr = [CfrStageConfig(threshold=THRESHOLD, pulse_len=2, guarantee=GUARANTEE) for _ in range(2)]
    return config


def lobes():
    """Input samples of every lobe, and which of them are real peaks."""
    n = np.arange(PERIODS)
    lobe = n // 3
    ramp = np.clip(np.minimum(n - 30, PERIODS - 60 - n) / 30, 0, 1)
    real = lobe % REAL_EVERY == 0
    return n, ramp, real


def envelope():
    """Raised-cosine lobes every three input samples, pointing to 225 degrees, every fifth one louder."""
    n, ramp, real = lobes()
    direction = -(1 + 1j) / np.sqrt(2)
    gain = np.where(real, REAL_GAIN, 1.0)
    return LOBE_AMPLITUDE * (1 + np.cos(2 * np.pi * n / 3)) * direction * ramp * gain


def stimulus(config, iterations=12):
    """Carrier inputs with empty lobes between real peaks, and the same without the empty lobes.

    Carriers 1 to 3 carry the plain lobes. Carrier 0 carries them with each quiet
    lobe trimmed, against the model's combiner and detector, until every quiet
    lobe gives a record whose coefficients are zero.
    """
    n, ramp, real = lobes()
    base = envelope()
    plain = quantize(base)
    trimmed = base.copy()
    quiet = [m for m in n if m % 3 == 0 and ramp[m] == 1 and not real[m]]
    direction = -(1 + 1j) / np.sqrt(2)

    # Trim each quiet lobe by its excess
    for _ in range(iterations):
        carrier0 = quantize(trimmed)
        bus = combiner.combine([carrier0, plain, plain, plain], config)
        records = {record.sample(): record for record in
                   cfr_peak.detect(bus["x"], bus["x0"], THRESHOLD, config.cfr[0].pulse_len)}
        untrimmed = 0
        for m in quiet:
            centre = 6 * m + COMPOSITE_OFFSET
            near = [records[s] for s in range(centre - 3, centre + 4) if s in records]
            if near and coefficient(near[0].alpha[0], WEIGHT, 0) == (0, 0):
                continue
            excess = abs(near[0].alpha[0]) if near else -1.0
            trimmed[m] -= (excess - EMPTY_EXCESS) * direction * 0.9
            untrimmed += 1
        if untrimmed == 0:
            break
    else:
        raise RuntimeError(f"{untrimmed} quiet lobes still carry a pulse after {iterations} trims")

    with_empty = [carrier0, plain, plain, plain]
    without_empty = [np.where(real, c, quantize(c * QUIET_GAIN)) for c in with_empty]
    return with_empty, without_empty, len(quiet)


def real_peak_samples(bus):
    """Composite samples of the real peaks' maxima."""
    magnitude = np.abs(np.asarray(bus["x"]).reshape(-1))
    top = (magnitude > THRESHOLD + 500) & (magnitude >= np.roll(magnitude, 1)) & (magnitude >= np.roll(magnitude, -1))
    return np.nonzero(top)[0]


def residuals(samples, centres, half_width=8):
    """Largest output magnitude around each real peak."""
    magnitude = np.abs(samples)
    return np.array([np.nanmax(magnitude[max(c - half_width, 0):c + half_width + 1]) for c in centres])
