# Stimulus of one-LSB and real CFR peaks

import numpy as np

from model import cfr_peak, combiner
from model.cfr_cancel import GRANT_DELAY, coefficient

import empty_peaks
from empty_peaks import COMPOSITE_OFFSET, QUIET_GAIN, THRESHOLD, WEIGHT, quantize

# Excess of a near-empty lobe, where every part of the coefficient is one LSB
NEAR_EMPTY_EXCESS = 4.5 * np.sqrt(2)

# Peaks with a larger excess than this are the real ones
REAL_EXCESS = 200


def one_lsb(gamma):
    return gamma != (0, 0) and max(abs(gamma[0]), abs(gamma[1])) == 1


def stimulus(config, iterations=12):
    """Carrier inputs with one-LSB lobes between real peaks, and the same without them.

    Carriers 1 to 3 carry the plain lobes. Carrier 0 carries them with each quiet
    lobe trimmed, against the model's combiner and detector, until every quiet
    lobe gives a record whose coefficient parts are all one LSB.
    """
    n, ramp, real = empty_peaks.lobes()
    base = empty_peaks.envelope()
    plain = quantize(base)
    trimmed = base.copy()
    quiet = [m for m in n if m % 3 == 0 and ramp[m] == 1 and not real[m]]
    direction = -(1 + 1j) / np.sqrt(2)

    # Trim each quiet lobe towards its target excess
    for _ in range(iterations):
        carrier0 = quantize(trimmed)
        bus = combiner.combine([carrier0, plain, plain, plain], config)
        records = {record.sample(): record for record in
                   cfr_peak.detect(bus["x"], bus["x0"], THRESHOLD, config.cfr[0].pulse_len)}
        untrimmed = 0
        for m in quiet:
            centre = 6 * m + COMPOSITE_OFFSET
            near = [records[s] for s in range(centre - 3, centre + 4) if s in records]
            if len(near) == 1 and one_lsb(coefficient(near[0].alpha[0], WEIGHT, 0)):
                continue
            excess = abs(near[0].alpha[0]) if near else -NEAR_EMPTY_EXCESS
            trimmed[m] -= (excess - NEAR_EMPTY_EXCESS) * direction * 0.9
            untrimmed += 1
        if untrimmed == 0:
            break
    else:
        raise RuntimeError(f"{untrimmed} quiet lobes still miss a one-LSB coefficient after {iterations} trims")

    # Lower only the lobes that were trimmed, so that the two runs differ nowhere else
    with_lsb = [carrier0, plain, plain, plain]
    keep = real | (ramp < 1)
    without_lsb = [np.where(keep, c, quantize(c * QUIET_GAIN)) for c in with_lsb]
    return with_lsb, without_lsb, len(quiet)


def real_grants(result, stage):
    """Peak samples of the real peaks of one stage, and which of them took a generator."""
    granted = {clock - GRANT_DELAY for clock, _, _ in result.cfr_events[stage].grants}
    real = [record for record in result.peaks[stage] if abs(record.alpha[0]) > REAL_EXCESS]
    return [record.sample() for record in real], [record.clock in granted for record in real]


def near_empty_count(result, stage):
    return sum(1 for record in result.peaks[stage]
               if all(one_lsb(coefficient(part, WEIGHT, 0)) or coefficient(part, WEIGHT, 0) == (0, 0)
                      for part in record.alpha)
               and any(one_lsb(coefficient(part, WEIGHT, 0)) for part in record.alpha))
