"""CFR cancellation: allocator, generators, budget gate, upconversion and subtraction"""

from dataclasses import dataclass, field

import numpy as np

from .config import NUM_CARRIERS, NUM_CPG, PULSE_HALF
from .fixed import saturate
from .sincos import sincos

CANCEL_W = 18
SAMPLE_W = 16
BUCKET_MAX = (1 << 48) - 1
ALLOCATE_DELAY = 11
GRANT_DELAY = 12
FLIGHT_CLOCKS = 42
STAGE_EXTRA = 38
TAP_EXTRA = 37

# P holds a quarter of the carrier energy, so the allowance shifts by 30, not 32
ALLOWANCE_SHIFT = 30
MAX_FRACTION_SHIFT = 3


def stage_latency(peak_latency):
    return peak_latency + STAGE_EXTRA


@dataclass
class PeakRecord:
    clock: int
    slot: int
    owner: int
    alpha: tuple

    def sample(self, peak_latency):
        return 2 * (self.clock - peak_latency) + self.slot


@dataclass
class StageEvents:
    drops: list = field(default_factory=list)
    refusals: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    admitted: list = field(default_factory=list)
    fractions: list = field(default_factory=list)

    def drop_count(self, group):
        return sum(1 for _, g in self.drops if g == group)

    def refusal_count(self, carrier):
        return sum(1 for _, c in self.refusals if c == carrier)


def guaranteed_shares(guarantee):
    first = min(guarantee[0], NUM_CPG)
    second = min(guarantee[1], NUM_CPG - first)
    return first, second


def coefficient(alpha, weight, phase):
    """gamma = alpha * w * conj(e^(j theta)) with the stage rounding."""
    cos, sin = sincos(phase)
    v_i = int(saturate((int(alpha.real) * weight + (1 << 14)) >> 15, CANCEL_W))
    v_q = int(saturate((int(alpha.imag) * weight + (1 << 14)) >> 15, CANCEL_W))
    gamma_i = int(saturate((v_i * int(cos) + v_q * int(sin) + (1 << 14)) >> 15, CANCEL_W))
    gamma_q = int(saturate((v_q * int(cos) - v_i * int(sin) + (1 << 14)) >> 15, CANCEL_W))
    return gamma_i, gamma_q


def shift_toward_zero(value, shift):
    magnitude = abs(value) >> shift
    return -magnitude if value < 0 else magnitude


def pulse_shape(table):
    """g(d) for d = -33 to +32, indexed by d + 33."""
    offsets = np.arange(-33, 33)
    shape = np.zeros(len(offsets), dtype=np.int64)
    inside = np.abs(offsets) <= PULSE_HALF - 1
    shape[inside] = np.asarray(table, dtype=np.int64)[np.abs(offsets[inside])]
    return shape


class CfrCancelModel:
    """One stage's cancellation in the sample domain of its input.

    The input bus holds per clock u: x and x0 (N, 2) complex, and per carrier
    phase (C, N, 2), energy (C, N), enable (C, N), group (C, N) and the
    cancellation of the earlier stages (C, N, 2) complex. The output holds the
    same fields for the same clock u; the stage adds stage_latency() clocks.
    """

    def __init__(self, stage, peak_latency, stage_cfg, carrier_cfgs, pulse_tables):
        self.stage = stage
        self.peak_latency = peak_latency
        self.cfg = stage_cfg
        self.carriers = carrier_cfgs
        self.shapes = [pulse_shape(t) for t in pulse_tables]
        self.tap = peak_latency + TAP_EXTRA

    def allowance_factor(self, carrier):
        beta = self.carriers[carrier].evm_budget
        share = self.cfg.share if self.stage == 0 else 1 << 16
        return (beta * beta * share) >> 16

    def run(self, bus, peaks):
        clocks = bus["x"].shape[0]
        samples = 2 * clocks
        events = StageEvents()
        leak = self.cfg.leak_shift
        quota = guaranteed_shares(self.cfg.guarantee)

        enable = np.repeat(np.asarray(bus["enable"], dtype=bool), 2, axis=1)
        group = np.repeat(np.asarray(bus["group"], dtype=np.int64), 2, axis=1)
        phase = np.asarray(bus["phase"], dtype=np.int64).reshape(NUM_CARRIERS, samples)
        cancel_in = np.asarray(bus["cancel"]).reshape(NUM_CARRIERS, samples)
        energy = np.asarray(bus["energy"], dtype=np.int64)

        # Full-precision generator sums per carrier, padded on both ends
        pad = 40
        accum_i = np.zeros((NUM_CARRIERS, samples + 2 * pad), dtype=np.int64)
        accum_q = np.zeros((NUM_CARRIERS, samples + 2 * pad), dtype=np.int64)

        def cancellation(carrier, start, stop):
            raw_i = accum_i[carrier, start + pad:stop + pad]
            raw_q = accum_q[carrier, start + pad:stop + pad]
            value_i = saturate((raw_i + (1 << 13)) >> 14, CANCEL_W)
            value_q = saturate((raw_q + (1 << 13)) >> 14, CANCEL_W)
            mask = enable[carrier, start:stop]
            return np.where(mask, value_i, 0), np.where(mask, value_q, 0)

        by_grant = {}
        for record in peaks:
            by_grant.setdefault(record.clock + GRANT_DELAY, []).append(record)
        assert all(len(v) == 1 for v in by_grant.values()), "two peak records in one clock"

        last_clock = clocks + self.tap + GRANT_DELAY + FLIGHT_CLOCKS + 4
        history_p = np.zeros((NUM_CARRIERS, last_clock + 2), dtype=object)
        history_b = np.zeros((NUM_CARRIERS, last_clock + 2), dtype=object)
        bucket_p = [0] * NUM_CARRIERS
        bucket_b = [0] * NUM_CARRIERS
        flight = [0] * NUM_CARRIERS
        leaving = {}
        grants = []

        for clock in range(last_clock):
            for c in range(NUM_CARRIERS):
                history_p[c, clock] = bucket_p[c]
                history_b[c, clock] = bucket_b[c]

            # Allocate and gate the peak granted in this clock
            record = by_grant.get(clock, [None])[0]
            admitted_now = [0] * NUM_CARRIERS
            if record is not None:
                decision = clock - 1
                busy = [g for g in grants if g[0] <= decision <= g[0] + 30 + g[1]]
                busy_units = {g[3] for g in busy}
                owned = [sum(1 for g in busy if g[2] == k) for k in range(2)]
                owner = record.owner
                other = 1 - owner
                unused_other = max(quota[other] - owned[other], 0)
                free = [u for u in range(NUM_CPG) if u not in busy_units]
                if len(free) > unused_other:
                    unit = free[0]
                    grants.append((clock, record.slot, owner, unit))
                    events.grants.append((clock, unit, owner))
                    peak_sample = record.sample(self.peak_latency)
                    self._gate_and_start(record, peak_sample, clock, enable, group, phase,
                                         history_p, history_b, flight, admitted_now,
                                         accum_i, accum_q, pad, samples, events)
                else:
                    events.drops.append((clock, owner))

            # Track the predicted energy in flight
            for c in range(NUM_CARRIERS):
                flight[c] += admitted_now[c]
                flight[c] -= leaving.pop((clock, c), 0)
                if admitted_now[c]:
                    leaving[(clock + FLIGHT_CLOCKS, c)] = leaving.get((clock + FLIGHT_CLOCKS, c), 0) + admitted_now[c]

            # Feed both buckets with the sample clock at the tap
            sample_clock = clock - self.tap
            for c in range(NUM_CARRIERS):
                carrier_energy = 0
                measured = 0
                if 0 <= sample_clock < clocks:
                    carrier_energy = int(energy[c, sample_clock])
                    value_i, value_q = cancellation(c, 2 * sample_clock, 2 * sample_clock + 2)
                    if self.stage > 0:
                        value_i = value_i + cancel_in[c, 2 * sample_clock:2 * sample_clock + 2].real.astype(np.int64)
                        value_q = value_q + cancel_in[c, 2 * sample_clock:2 * sample_clock + 2].imag.astype(np.int64)
                    measured = int(np.sum(value_i * value_i) + np.sum(value_q * value_q))
                bucket_p[c] = min(BUCKET_MAX, bucket_p[c] - (bucket_p[c] >> leak) + carrier_energy)
                bucket_b[c] = min(BUCKET_MAX, bucket_b[c] - (bucket_b[c] >> leak) + measured)

        # Cancellation, upconversion and subtraction
        cancel_out = np.zeros((NUM_CARRIERS, samples), dtype=np.complex128)
        up_i = np.zeros((NUM_CARRIERS, samples), dtype=np.int64)
        up_q = np.zeros((NUM_CARRIERS, samples), dtype=np.int64)
        for c in range(NUM_CARRIERS):
            value_i, value_q = cancellation(c, 0, samples)
            cos, sin = sincos(phase[c])
            up_i[c] = value_i * cos - value_q * sin
            up_q[c] = value_i * sin + value_q * cos
            total_i = saturate(cancel_in[c].real.astype(np.int64) + value_i, CANCEL_W)
            total_q = saturate(cancel_in[c].imag.astype(np.int64) + value_q, CANCEL_W)
            cancel_out[c] = total_i + 1j * total_q
        group_zero = group == 0
        sum_i = (np.sum(up_i, axis=0) + (1 << 14)) >> 15
        sum_q = (np.sum(up_q, axis=0) + (1 << 14)) >> 15
        zero_i = (np.sum(np.where(group_zero, up_i, 0), axis=0) + (1 << 14)) >> 15
        zero_q = (np.sum(np.where(group_zero, up_q, 0), axis=0) + (1 << 14)) >> 15

        x = np.asarray(bus["x"]).reshape(samples)
        x0 = np.asarray(bus["x0"]).reshape(samples)
        out_x = saturate(x.real.astype(np.int64) - sum_i, SAMPLE_W) + 1j * saturate(x.imag.astype(np.int64) - sum_q, SAMPLE_W)
        out_x0 = saturate(x0.real.astype(np.int64) - zero_i, SAMPLE_W) + 1j * saturate(x0.imag.astype(np.int64) - zero_q, SAMPLE_W)

        out = dict(bus)
        out["x"] = out_x.reshape(clocks, 2)
        out["x0"] = out_x0.reshape(clocks, 2)
        out["cancel"] = cancel_out.reshape(NUM_CARRIERS, clocks, 2)
        self.history_p = history_p
        self.history_b = history_b
        return out, events

    def _gate_and_start(self, record, peak_sample, clock, enable, group, phase, history_p,
                        history_b, flight, admitted_now, accum_i, accum_q, pad, samples, events):
        for c in range(NUM_CARRIERS):
            if not (0 <= peak_sample < samples) or not enable[c, peak_sample]:
                continue
            carrier_group = int(group[c, peak_sample])
            alpha = record.alpha[carrier_group]
            gamma_i, gamma_q = coefficient(alpha, self.carriers[c].cfr_weight, phase[c, peak_sample])
            if gamma_i == 0 and gamma_q == 0:
                continue

            # Find the largest fraction that fits the allowance
            predicted = ((gamma_i * gamma_i + gamma_q * gamma_q) * self.carriers[c].pulse_energy) >> 10
            allowance = min(BUCKET_MAX, (int(history_p[c, clock - 3]) * self.allowance_factor(c)) >> ALLOWANCE_SHIFT) if clock >= 3 else 0
            spent = int(history_b[c, clock - 1]) if clock >= 1 else 0
            shift = next((r for r in range(MAX_FRACTION_SHIFT + 1)
                          if spent + (predicted >> (2 * r)) + flight[c] <= allowance), None)
            if shift != 0:
                events.refusals.append((clock + 1, c))
            if shift is None:
                continue

            # Hand the generator the fraction, rounded toward zero
            gamma_i = shift_toward_zero(gamma_i, shift)
            gamma_q = shift_toward_zero(gamma_q, shift)
            admitted_now[c] = predicted >> (2 * shift)
            events.admitted.append((clock, c, gamma_i, gamma_q))
            if shift:
                events.fractions.append((clock, c, shift))

            # Add the pulse to the carrier's generator sum
            start = peak_sample - 33
            shape = self.shapes[c]
            accum_i[c, start + pad:start + pad + len(shape)] += gamma_i * shape
            accum_q[c, start + pad:start + pad + len(shape)] += gamma_q * shape
