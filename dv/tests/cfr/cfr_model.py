"""Clock-level model of one CFR stage, written from the CFR cancellation document."""

import re
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from model.sincos import sincos

ROOT = Path(__file__).resolve().parents[3]

NUM_CARRIERS = 4
NUM_GROUPS = 2
NUM_CPG = 8
PULSE_HALF = 32
SPAN_CLOCKS = 32
BUCKET_MAX = (1 << 48) - 1
FULL_SHARE = 1 << 16


def peak_latency():
    """PEAK_LATENCY as the peak detector's package defines it."""
    text = (ROOT / "rtl/cfr/sdf_cfr_pkg.sv").read_text()
    match = re.search(r"PEAK_LATENCY\s*=\s*(\d+)", text)
    if not match:
        raise RuntimeError("PEAK_LATENCY not found in sdf_cfr_pkg.sv")
    return int(match.group(1))


PEAK_LATENCY = peak_latency()
STAGE_LATENCY = PEAK_LATENCY + 38
FEED_TAP = PEAK_LATENCY + 37
REQUEST_DELAY = 11
GRANT_DELAY = 12
RETIRE_DELAY = 42
PART_TRIES = 4


def sat(value, width):
    limit = 1 << (width - 1)
    return max(-limit, min(limit - 1, value))


@dataclass
class StageSettings:
    share: int = 0x8000
    leak_shift: int = 10
    guaranteed: tuple = (4, 4)


@dataclass
class CarrierSettings:
    weight: int = 0x2000
    budget: int = 0x0666
    energy: int = 0


@dataclass
class Peak:
    clock: int
    slot: int
    owner: int
    alpha: tuple  # ((i0, q0), (i1, q1))


@dataclass
class Inputs:
    """Stage input per clock; complex parts as int arrays."""

    xi: np.ndarray
    xq: np.ndarray
    x0i: np.ndarray
    x0q: np.ndarray
    phase: np.ndarray
    energy: np.ndarray
    enable: np.ndarray
    group: np.ndarray
    ci: np.ndarray
    cq: np.ndarray

    @classmethod
    def zeros(cls, clocks):
        return cls(
            xi=np.zeros((clocks, 2), np.int64), xq=np.zeros((clocks, 2), np.int64),
            x0i=np.zeros((clocks, 2), np.int64), x0q=np.zeros((clocks, 2), np.int64),
            phase=np.zeros((clocks, NUM_CARRIERS, 2), np.int64),
            energy=np.zeros((clocks, NUM_CARRIERS), np.int64),
            enable=np.zeros((clocks, NUM_CARRIERS), np.int64),
            group=np.zeros((clocks, NUM_CARRIERS), np.int64),
            ci=np.zeros((clocks, NUM_CARRIERS, 2), np.int64),
            cq=np.zeros((clocks, NUM_CARRIERS, 2), np.int64))

    def __len__(self):
        return self.xi.shape[0]


@dataclass
class Pulse:
    grant: int
    slot: int
    sample: int
    gamma: list
    kill: int


@dataclass
class Result:
    out: Inputs
    drop: np.ndarray
    refusal: np.ndarray
    pulses: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    admissions: list = field(default_factory=list)


_COS, _SIN = (table.astype(np.int64).tolist() for table in sincos(np.arange(1 << 16)))


def cos_sin(phase):
    phase = int(phase) & 0xFFFF
    return _COS[phase], _SIN[phase]


def shift_toward_zero(value, shift):
    """value / 2**shift rounded toward zero."""
    return -((-value) >> shift) if value < 0 else value >> shift


def gamma_of(alpha, weight, phase):
    """gamma = alpha * w * conj(e^(j theta)) with the document's rounding."""
    vi = sat((alpha[0] * weight + (1 << 14)) >> 15, 18)
    vq = sat((alpha[1] * weight + (1 << 14)) >> 15, 18)
    cos, sin = cos_sin(phase)
    gi = sat((vi * cos + vq * sin + (1 << 14)) >> 15, 18)
    gq = sat((vq * cos - vi * sin + (1 << 14)) >> 15, 18)
    return gi, gq


def run_stage(stage, inputs, peaks, settings, carriers, table_at, clear, clocks):
    """Simulate one stage for `clocks` clocks; input clock u enters in clock u.

    table_at(clock) returns the pulse table (4 x 32 ints) read in that clock.
    clear is a boolean array over clocks.
    """
    n_in = len(inputs)
    clear = np.asarray(clear, bool)
    if len(clear) < clocks:
        clear = np.concatenate([clear, np.zeros(clocks - len(clear), bool)])
    clear_count = np.concatenate([[0], np.cumsum(clear.astype(np.int64))])

    def clear_between(first, last):
        first = max(first, 0)
        if last < first:
            return False
        return clear_count[last + 1] - clear_count[first] > 0

    def next_clear(first):
        later = np.nonzero(clear[first:])[0]
        return first + int(later[0]) if len(later) else 1 << 60

    latency = STAGE_LATENCY
    out = Inputs.zeros(clocks)
    drop = np.zeros((clocks + 2, NUM_GROUPS), np.int64)
    refusal = np.zeros((clocks + 2, NUM_CARRIERS), np.int64)
    result = Result(out=out, drop=drop, refusal=refusal)

    peaks_by_clock = {peak.clock: peak for peak in peaks}
    requests = {}
    grants = {}

    # Allocator state
    remaining = [0] * NUM_CPG
    owner = [0] * NUM_CPG
    share0 = min(settings.guaranteed[0], NUM_CPG)
    share1 = min(settings.guaranteed[1], NUM_CPG - share0)
    shares = (share0, share1)

    # Budget state, register values per clock
    share = settings.share if stage == 0 else FULL_SHARE
    scale = [((c.budget * c.budget) * share) >> 16 for c in carriers]
    carrier_bucket = np.zeros((clocks + 2, NUM_CARRIERS), object)
    injected_bucket = np.zeros((clocks + 2, NUM_CARRIERS), object)
    in_flight = np.zeros((clocks + 2, NUM_CARRIERS), object)
    retire = {}
    pulses = []
    active = []
    lam = settings.leak_shift

    def allowance(clock, carrier):
        source = clock - 3
        bucket = int(carrier_bucket[source][carrier]) if source >= 0 else 0
        return min(BUCKET_MAX, (bucket * scale[carrier]) >> 30)

    def own_cancel(u):
        """c_c(u) per carrier and slot, as (i, q)."""
        values = [[(0, 0), (0, 0)] for _ in range(NUM_CARRIERS)]
        if u < 0 or u >= n_in:
            return values
        while active and active[0].sample + 2 * PULSE_HALF < 2 * u:
            active.pop(0)
        for carrier in range(NUM_CARRIERS):
            if not inputs.enable[u][carrier]:
                continue
            for slot in range(2):
                n = 2 * u + slot
                total_i = 0
                total_q = 0
                for pulse in active:
                    d = n - pulse.sample
                    if abs(d) > PULSE_HALF - 1:
                        continue
                    j = (d - slot + 32 + pulse.slot) // 2
                    count_clock = pulse.grant + 1 + j
                    if count_clock >= pulse.kill:
                        continue
                    tap = table_at(count_clock + 1)[carrier][abs(d)]
                    total_i += pulse.gamma[carrier][0] * tap
                    total_q += pulse.gamma[carrier][1] * tap
                values[carrier][slot] = (sat((total_i + (1 << 13)) >> 14, 18),
                                         sat((total_q + (1 << 13)) >> 14, 18))
        return values

    for clock in range(clocks):
        # Peak record
        peak = peaks_by_clock.get(clock)
        sample_clock = clock - PEAK_LATENCY
        if peak is not None and sample_clock >= 0 and not clear_between(sample_clock, clock):
            parts = []
            for carrier in range(NUM_CARRIERS):
                if sample_clock < n_in:
                    group = int(inputs.group[sample_clock][carrier])
                    enabled = int(inputs.enable[sample_clock][carrier])
                    phase = int(inputs.phase[sample_clock][carrier][peak.slot])
                else:
                    group, enabled, phase = 0, 0, 0
                gamma = gamma_of(peak.alpha[group], carriers[carrier].weight, phase)
                parts.append((enabled, gamma))
            requests[clock + REQUEST_DELAY] = (peak, parts)

        # Allocator decision
        request = requests.pop(clock, None)
        take = None
        if request is not None and not clear_between(request[0].clock, clock):
            peak = request[0]
            busy = [value != 0 for value in remaining]
            used = [sum(1 for index in range(NUM_CPG) if busy[index] and owner[index] == group)
                    for group in range(NUM_GROUPS)]
            unused = [max(shares[group] - used[group], 0) for group in range(NUM_GROUPS)]
            free = [index for index in range(NUM_CPG) if not busy[index]]
            if free and len(free) > unused[1 - peak.owner]:
                take = free[0]
                grants[clock + 1] = (take, request)
            else:
                drop[clock + 1][peak.owner] = 1
        if clear[clock]:
            remaining = [0] * NUM_CPG
            owner = [0] * NUM_CPG
        else:
            remaining = [max(value - 1, 0) for value in remaining]
            if take is not None:
                remaining[take] = SPAN_CLOCKS - 1 + request[0].slot
                owner[take] = request[0].owner

        # Budget gate and generator start
        admitted = [0] * NUM_CARRIERS
        grant = grants.pop(clock, None)
        if grant is not None and not clear[clock]:
            index, (peak, parts) = grant
            gammas = []
            for carrier in range(NUM_CARRIERS):
                enabled, gamma = parts[carrier]
                if not enabled or gamma == (0, 0):
                    gammas.append((0, 0))
                    continue
                predict = ((gamma[0] ** 2 + gamma[1] ** 2) * carriers[carrier].energy) >> 10
                measured = int(injected_bucket[clock - 1][carrier]) if clock >= 1 else 0
                limit = allowance(clock, carrier)
                shift = next((part for part in range(PART_TRIES)
                              if measured + (predict >> (2 * part)) + int(in_flight[clock][carrier])
                              <= limit), None)
                if shift != 0:
                    refusal[clock + 1][carrier] = 1
                if shift is None:
                    gammas.append((0, 0))
                    continue
                charge = predict >> (2 * shift)
                admitted[carrier] = charge
                retire.setdefault(clock + RETIRE_DELAY, [0] * NUM_CARRIERS)
                retire[clock + RETIRE_DELAY][carrier] += charge
                gammas.append((shift_toward_zero(gamma[0], shift), shift_toward_zero(gamma[1], shift)))
                result.admissions.append((clock, carrier, shift, gamma))
            pulse = Pulse(grant=clock, slot=peak.slot,
                          sample=2 * (peak.clock - PEAK_LATENCY) + peak.slot,
                          gamma=gammas, kill=next_clear(clock))
            pulses.append(pulse)
            active.append(pulse)
            result.grants.append((clock, index, peak.clock))

        # Sample leaving the stage, and its bucket inputs
        u = clock - FEED_TAP
        live = u >= 0 and not clear_between(u, clock)
        own = own_cancel(u) if 0 <= u < n_in else None
        retire_now = retire.pop(clock, [0] * NUM_CARRIERS)
        if clear[clock]:
            retire.clear()
        for carrier in range(NUM_CARRIERS):
            energy = 0
            measured = 0
            if live and u < n_in:
                energy = int(inputs.energy[u][carrier])
                for slot in range(2):
                    total_i = own[carrier][slot][0]
                    total_q = own[carrier][slot][1]
                    if stage > 0:
                        total_i += int(inputs.ci[u][carrier][slot])
                        total_q += int(inputs.cq[u][carrier][slot])
                    measured += total_i * total_i + total_q * total_q
            if clear[clock]:
                carrier_bucket[clock + 1][carrier] = 0
                injected_bucket[clock + 1][carrier] = 0
                in_flight[clock + 1][carrier] = 0
                continue
            bucket = int(carrier_bucket[clock][carrier])
            carrier_bucket[clock + 1][carrier] = min(BUCKET_MAX, bucket - (bucket >> lam) + energy)
            bucket = int(injected_bucket[clock][carrier])
            injected_bucket[clock + 1][carrier] = min(BUCKET_MAX, bucket - (bucket >> lam) + measured)
            in_flight[clock + 1][carrier] = (int(in_flight[clock][carrier]) + admitted[carrier]
                                             - retire_now[carrier])

        # Output register
        if clock + 1 < clocks and live and u < n_in:
            target = clock + 1
            total = [[0, 0], [0, 0]]
            total0 = [[0, 0], [0, 0]]
            for carrier in range(NUM_CARRIERS):
                for slot in range(2):
                    cos, sin = cos_sin(inputs.phase[u][carrier][slot])
                    ci, cq = own[carrier][slot]
                    ri = ci * cos - cq * sin
                    rq = ci * sin + cq * cos
                    total[slot][0] += ri
                    total[slot][1] += rq
                    if inputs.group[u][carrier] == 0:
                        total0[slot][0] += ri
                        total0[slot][1] += rq
                    out.ci[target][carrier][slot] = sat(int(inputs.ci[u][carrier][slot]) + ci, 18)
                    out.cq[target][carrier][slot] = sat(int(inputs.cq[u][carrier][slot]) + cq, 18)
            for slot in range(2):
                out.xi[target][slot] = sat(int(inputs.xi[u][slot]) - ((total[slot][0] + (1 << 14)) >> 15), 16)
                out.xq[target][slot] = sat(int(inputs.xq[u][slot]) - ((total[slot][1] + (1 << 14)) >> 15), 16)
                out.x0i[target][slot] = sat(int(inputs.x0i[u][slot]) - ((total0[slot][0] + (1 << 14)) >> 15), 16)
                out.x0q[target][slot] = sat(int(inputs.x0q[u][slot]) - ((total0[slot][1] + (1 << 14)) >> 15), 16)
            out.phase[target] = inputs.phase[u]
            out.energy[target] = inputs.energy[u]
            out.enable[target] = inputs.enable[u]
            out.group[target] = inputs.group[u]

    result.pulses = pulses
    result.drop = drop[:clocks]
    result.refusal = refusal[:clocks]
    return result
