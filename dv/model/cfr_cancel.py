"""CFR cancellation: allocator, generators, budget gate, upconversion and subtraction"""

from dataclasses import dataclass, field

import numpy as np

from .cfr_peak import PEAK_LATENCY, PeakRecord
from .config import NUM_CARRIERS, NUM_CFR_STAGES, NUM_CPG, NUM_GROUPS, PULSE_HALF
from .fixed import saturate
from .sincos import cos_sin, sincos

CANCEL_W = 18
SAMPLE_W = 16
BUCKET_MAX = (1 << 48) - 1
CHARGE_MAX = (1 << 42) - 1
FULL_SHARE = 1 << 16
ALLOCATE_DELAY = 11
GRANT_DELAY = 12
FLIGHT_CLOCKS = 42
STAGE_EXTRA = 38
TAP_EXTRA = 37
SPAN_CLOCKS = 32
STAGE_LATENCY = PEAK_LATENCY + STAGE_EXTRA
FEED_TAP = PEAK_LATENCY + TAP_EXTRA

# P holds a quarter of the carrier energy, so the allowance shifts by 30, not 32
ALLOWANCE_SHIFT = 30
MAX_FRACTION_SHIFT = 3
FAST_METER_SHIFT = 2
FAST_MARGIN_SHIFT = 2
HOLD_SHIFT = 3
HOLD_LEAK_OFFSET = 5
HOLD_SHIFT_CAP = 6
HOLD_LONG_OFFSET = 8
ROOM_SHIFT = 3
SPILL_FLIGHT_CLOCKS = 4
SPILL_FEED_DELAY = 3
ENERGY_SHIFT = 10
SPILL_FULL_SCALE = 0xFFFF
WEAK_PAIR_LIMIT = 256

# An earlier stage's charge on a peak of input clock u is in flight from clock u + CARRY_FIRST
# to u + CARRY_LAST, from the grant of a peak of this stage a whole pulse span earlier to A + 42
# of a peak of this stage on the same sample
CARRY_FIRST = PEAK_LATENCY + GRANT_DELAY - SPAN_CLOCKS
CARRY_LAST = PEAK_LATENCY + GRANT_DELAY + FLIGHT_CLOCKS

# Sample offsets of the pulse taps from the peak, and their table indices
TAP_OFFSETS = np.arange(-(PULSE_HALF - 1), PULSE_HALF)
TAP_DISTANCES = np.abs(TAP_OFFSETS)


def carries_pulse(enabled, gamma):
    """An enabled part carries a pulse when a component of its coefficient is 2 or more in magnitude."""
    return bool(enabled) and (abs(gamma[0]) >= 2 or abs(gamma[1]) >= 2)


def hold_shift(leak):
    return max(HOLD_SHIFT, min(HOLD_SHIFT_CAP, leak - HOLD_LEAK_OFFSET), leak - HOLD_LONG_OFFSET)


def stage_latency(peak_latency=PEAK_LATENCY):
    return peak_latency + STAGE_EXTRA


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


@dataclass
class StageBus:
    """Stage bus by clock, complex parts as integer arrays."""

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
    rxi: np.ndarray = None
    rxq: np.ndarray = None
    rx0i: np.ndarray = None
    rx0q: np.ndarray = None
    charge: np.ndarray = None
    spill: np.ndarray = None

    def __post_init__(self):
        # Take the composite as the raw composite where none is given, as stage 0 does
        for raw, own in (("rxi", "xi"), ("rxq", "xq"), ("rx0i", "x0i"), ("rx0q", "x0q")):
            if getattr(self, raw) is None:
                setattr(self, raw, getattr(self, own).copy())
        if self.charge is None:
            self.charge = np.zeros((self.xi.shape[0], NUM_CARRIERS), np.int64)
        if self.spill is None:
            self.spill = np.zeros((self.xi.shape[0], NUM_CARRIERS), np.int64)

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

    @classmethod
    def from_bus(cls, bus):
        """Stage bus from a combiner or stage bus dictionary, whose raw composite may be absent."""
        x = np.asarray(bus["x"])
        x0 = np.asarray(bus["x0"])
        raw = np.asarray(bus.get("raw_x", x))
        raw0 = np.asarray(bus.get("raw_x0", x0))
        cancel = np.transpose(np.asarray(bus["cancel"]), (1, 0, 2))
        charge = bus.get("charge")
        spill = bus.get("spill")
        return cls(
            xi=x.real.astype(np.int64), xq=x.imag.astype(np.int64),
            x0i=x0.real.astype(np.int64), x0q=x0.imag.astype(np.int64),
            phase=np.transpose(np.asarray(bus["phase"], dtype=np.int64), (1, 0, 2)).copy(),
            energy=np.asarray(bus["energy"], dtype=np.int64).T.copy(),
            enable=np.asarray(bus["enable"], dtype=np.int64).T.copy(),
            group=np.asarray(bus["group"], dtype=np.int64).T.copy(),
            ci=cancel.real.astype(np.int64), cq=cancel.imag.astype(np.int64),
            rxi=raw.real.astype(np.int64), rxq=raw.imag.astype(np.int64),
            rx0i=raw0.real.astype(np.int64), rx0q=raw0.imag.astype(np.int64),
            charge=None if charge is None else np.asarray(charge, dtype=np.int64).T.copy(),
            spill=None if spill is None else np.asarray(spill, dtype=np.int64).T.copy())

    def to_bus(self, bus, first, count):
        """Copy of a bus dictionary with the fields of clocks first to first + count - 1 of this bus."""
        span = slice(first, first + count)
        out = dict(bus)
        out["x"] = self.xi[span] + 1j * self.xq[span]
        out["x0"] = self.x0i[span] + 1j * self.x0q[span]
        out["raw_x"] = self.rxi[span] + 1j * self.rxq[span]
        out["raw_x0"] = self.rx0i[span] + 1j * self.rx0q[span]
        out["cancel"] = np.transpose(self.ci[span] + 1j * self.cq[span], (1, 0, 2))
        out["charge"] = self.charge[span].T.copy()
        out["spill"] = self.spill[span].T.copy()
        return out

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
class StageResult:
    out: StageBus
    drop: np.ndarray
    refusal: np.ndarray
    pulses: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    admissions: list = field(default_factory=list)
    owners: dict = field(default_factory=dict)
    state: dict = field(default_factory=dict)


def guaranteed_shares(guarantee):
    first = min(guarantee[0], NUM_CPG)
    second = min(guarantee[1], NUM_CPG - first)
    return first, second


def alpha_parts(alpha):
    if isinstance(alpha, complex):
        return int(alpha.real), int(alpha.imag)
    return int(alpha[0]), int(alpha[1])


def coefficient(alpha, weight, phase):
    """gamma = alpha * w * conj(e^(j theta)) with the stage rounding."""
    alpha_i, alpha_q = alpha_parts(alpha)
    cos, sin = cos_sin(phase)
    v_i = saturate((alpha_i * weight + (1 << 14)) >> 15, CANCEL_W)
    v_q = saturate((alpha_q * weight + (1 << 14)) >> 15, CANCEL_W)
    gamma_i = saturate((v_i * cos + v_q * sin + (1 << 14)) >> 15, CANCEL_W)
    gamma_q = saturate((v_q * cos - v_i * sin + (1 << 14)) >> 15, CANCEL_W)
    return gamma_i, gamma_q


def shift_toward_zero(value, shift):
    magnitude = abs(value) >> shift
    return -magnitude if value < 0 else magnitude


def fast_leak(leak):
    return leak - FAST_METER_SHIFT if leak >= FAST_METER_SHIFT else 0


def allowance_factor(stage, stage_cfg, carrier_cfg):
    share = stage_cfg.share if stage == 0 else FULL_SHARE
    return (carrier_cfg.evm_budget * carrier_cfg.evm_budget * share) >> 16


def spill_energies(spill_table):
    """(eta, xi) of every pair of carriers as integers, the diagonal and a missing table zero."""
    pairs = [[(0, 0)] * NUM_CARRIERS for _ in range(NUM_CARRIERS)]
    if spill_table is None:
        return pairs
    for source in range(NUM_CARRIERS):
        for target in range(NUM_CARRIERS):
            if source != target:
                eta, xi = spill_table[source][target]
                pairs[source][target] = (int(eta), int(xi))
    return pairs


def stale_pairs(pairs, marks):
    """The pairs that the gate charges while the carriers of the mask `marks` are stale."""
    charged = [list(row) for row in pairs]
    for carrier in range(NUM_CARRIERS):
        if not marks >> carrier & 1:
            continue
        for other in range(NUM_CARRIERS):
            if other != carrier:
                charged[carrier][other] = (SPILL_FULL_SCALE, SPILL_FULL_SCALE)
                charged[other][carrier] = (SPILL_FULL_SCALE, SPILL_FULL_SCALE)
    return charged


def run_stage(stage, inputs, peaks, stage_cfg, carriers, table_at, clear, clocks, spill_table=None,
              stale_marks=None, keep_state=True):
    """One CFR stage, clock by clock, for `clocks` clocks; input clock u enters in clock u.

    peaks are PeakRecords by record clock, carriers the CarrierConfigs, and
    table_at(clock) returns the pulse tables (carriers x 32) read in that clock.
    clear is a boolean array over clocks. spill_table[c][d] holds (eta, xi) in Q6.10.
    stale_marks lists (clock, mask): from that clock on, the gate decides with the BR_CFR_STALE mask.
    The output of input clock u leaves in clock u + STAGE_LATENCY. keep_state=False leaves the
    register values per clock out of result.state.

    Only the allocator, the gate and the buckets run clock by clock. Each pulse adds its taps
    to the cancellation of the input clocks it covers when it starts, and the upconversion and
    the output bus are formed from the cancellation of every clock after the loop.
    """
    n_in = len(inputs)
    clear = np.asarray(clear, bool)
    if len(clear) < clocks:
        clear = np.concatenate([clear, np.zeros(clocks - len(clear), bool)])
    clear_count = np.concatenate([[0], np.cumsum(clear.astype(np.int64))])
    clear_counts = clear_count.tolist()
    clears = clear.tolist()

    def clear_between(first, last):
        first = max(first, 0)
        if last < first:
            return False
        return clear_counts[last + 1] - clear_counts[first] > 0

    # Find the next clear from every clock
    next_clears = [1 << 60] * (len(clears) + 1)
    for index in range(len(clears) - 1, -1, -1):
        next_clears[index] = index if clears[index] else next_clears[index + 1]

    out = StageBus.zeros(clocks)
    drop = np.zeros((clocks + 2, NUM_GROUPS), np.int64)
    refusal = np.zeros((clocks + 2, NUM_CARRIERS), np.int64)
    result = StageResult(out=out, drop=drop, refusal=refusal)

    # Read the input bus as Python integers
    groups = inputs.group.tolist()
    enables = inputs.enable.tolist()
    energies = inputs.energy.tolist()
    if stage > 0:
        earlier_i = inputs.ci.tolist()
        earlier_q = inputs.cq.tolist()
        earlier_spill = inputs.spill.tolist()
    charges = inputs.charge.tolist()

    peaks_by_clock = {peak.clock: peak for peak in peaks}
    requests = {}
    grants = {}

    # Allocator state
    remaining = [0] * NUM_CPG
    owner = [0] * NUM_CPG
    shares = guaranteed_shares(stage_cfg.guarantee)

    # Budget state, register values per clock
    factor = [allowance_factor(stage, stage_cfg, c) for c in carriers]
    zero_row = [0] * NUM_CARRIERS
    carrier_bucket = [zero_row] * (clocks + 2)
    fast_meter = [zero_row] * (clocks + 2)
    meter = [zero_row] * (clocks + 2)
    hold = [zero_row] * (clocks + 2)
    spend = [zero_row] * (clocks + 2)
    room = [zero_row] * (clocks + 2)
    allowances = [zero_row] * (clocks + 2)
    injected_bucket = [zero_row] * (clocks + 2)
    slow_held = [zero_row] * (clocks + 2)
    caps = [zero_row] * (clocks + 2)
    capped = [zero_row] * (clocks + 2)
    rem = {name: [zero_row] * (clocks + 2) for name in ("P", "Q", "B", "K")}
    car = {name: [zero_row] * (clocks + 2) for name in ("P", "Q", "B", "K")}
    in_flight = [zero_row] * (clocks + 2)
    retire = {}
    carry_in = {}
    carry_out = {}
    own_charge = {}
    own_spill = {}
    spill_feed = {}
    table_pairs = spill_energies(spill_table)
    marked_pairs = {0: table_pairs}
    mark_changes = sorted(stale_marks or [])
    pulses = []
    leak = stage_cfg.leak_shift
    short_leak = fast_leak(leak)
    meter_scale = leak - short_leak
    hold_bits = hold_shift(leak)
    last_stage = stage == NUM_CFR_STAGES - 1
    later_stage = stage > 0
    cancel_max = (1 << (CANCEL_W - 1)) - 1
    cancel_min = -(1 << (CANCEL_W - 1))

    # Tap sums of the granted pulses and the cancellation c_c(u), per input clock, carrier and slot
    sum_i = np.zeros((max(n_in, 1), NUM_CARRIERS, 2), np.int64)
    sum_q = np.zeros((max(n_in, 1), NUM_CARRIERS, 2), np.int64)
    table_cache = {}
    own_rows = [None] * n_in
    touched = [False] * n_in
    zero_cancel = [((0, 0), (0, 0))] * NUM_CARRIERS

    def allowance(clock, carrier):
        # The allowance pipeline holds stale values for three clocks after a clear
        source = clock - 3
        if source < 0 or clear_between(source, clock - 1):
            return 0
        return min(BUCKET_MAX, (slow_held[source][carrier] * factor[carrier]) >> ALLOWANCE_SHIFT)

    def table_array(clock):
        """Pulse tables read in a clock as an integer array, converted once per table."""
        tables = table_at(clock)
        known = table_cache.get(id(tables))
        if known is None or known[0] is not tables:
            known = (tables, np.asarray(tables, dtype=np.int64))
            table_cache[id(tables)] = known
        return known[1]

    def add_taps(pulse):
        """Add a pulse's taps to the tap sums of the input clocks whose cancellation is still to come."""
        samples = pulse.sample + TAP_OFFSETS
        clocks_in = samples >> 1
        slots = samples & 1

        # Each tap is read from the table in the clock of its generator count
        count_clocks = pulse.grant + 1 + (TAP_OFFSETS - slots + 32 + pulse.slot) // 2
        keep = ((clocks_in >= max(0, pulse.grant - FEED_TAP)) & (clocks_in < n_in)
                & (count_clocks < pulse.kill))
        if not keep.any():
            return
        clocks_in = clocks_in[keep]
        slots = slots[keep]
        distances = TAP_DISTANCES[keep]
        tables = [table_array(clock + 1) for clock in (count_clocks[keep] + 1).tolist()]
        if all(table is tables[0] for table in tables):
            taps = tables[0][:, distances].T
        else:
            taps = np.array([table[:, distance] for table, distance in zip(tables, distances.tolist())])
        gamma = np.array(pulse.gamma, np.int64)
        sum_i[clocks_in, :, slots] += taps * gamma[:, 0]
        sum_q[clocks_in, :, slots] += taps * gamma[:, 1]
        for u in clocks_in.tolist():
            touched[u] = True

    def own_cancel(u):
        """c_c(u) per carrier and slot, as (i, q), from the pulses granted so far."""
        if not touched[u]:
            own_rows[u] = zero_cancel
            return zero_cancel
        values = []
        row_i = sum_i[u].tolist()
        row_q = sum_q[u].tolist()
        for carrier in range(NUM_CARRIERS):
            if not enables[u][carrier]:
                values.append(((0, 0), (0, 0)))
                continue
            parts = []
            for slot in range(2):
                value_i = max(cancel_min, min(cancel_max, (row_i[carrier][slot] + (1 << 13)) >> 14))
                value_q = max(cancel_min, min(cancel_max, (row_q[carrier][slot] + (1 << 13)) >> 14))
                parts.append((value_i, value_q))
            values.append(parts)
        own_rows[u] = values
        return values

    for clock in range(clocks):
        # Take the peak record and compute its coefficients
        peak = peaks_by_clock.get(clock)
        sample_clock = clock - PEAK_LATENCY
        if peak is not None and sample_clock >= 0 and not clear_between(sample_clock, clock):
            parts = []
            for carrier in range(NUM_CARRIERS):
                if sample_clock < n_in:
                    group = groups[sample_clock][carrier]
                    enabled = enables[sample_clock][carrier]
                    phase = int(inputs.phase[sample_clock, carrier, peak.slot])
                else:
                    group, enabled, phase = 0, 0, 0
                gamma = coefficient(peak.alpha[group], carriers[carrier].cfr_weight, phase)
                parts.append((enabled, gamma, group))

            # Remove an empty peak before the allocator, and hand a peak to the other group when only
            # that group's parts carry a pulse
            carrying = [group for enabled, gamma, group in parts if carries_pulse(enabled, gamma)]
            if carrying:
                owner_group = peak.owner if peak.owner in carrying else 1 - peak.owner
                result.owners[peak.clock] = owner_group
                requests[clock + ALLOCATE_DELAY] = (peak, parts, owner_group)

        # Decide on a generator
        request = requests.pop(clock, None) if requests else None
        take = None
        if request is not None and not clear_between(request[0].clock, clock):
            peak, _, owner_group = request
            busy = [value != 0 for value in remaining]
            used = [sum(1 for index in range(NUM_CPG) if busy[index] and owner[index] == group)
                    for group in range(NUM_GROUPS)]
            unused = [max(shares[group] - used[group], 0) for group in range(NUM_GROUPS)]
            free = [index for index in range(NUM_CPG) if not busy[index]]
            if free and len(free) > unused[1 - owner_group]:
                take = free[0]
                grants[clock + 1] = (take, request)
            else:
                drop[clock + 1][owner_group] = 1
        if clears[clock]:
            remaining = [0] * NUM_CPG
            owner = [0] * NUM_CPG
        elif any(remaining) or take is not None:
            remaining = [max(value - 1, 0) for value in remaining]
            if take is not None:
                remaining[take] = SPAN_CLOCKS - 1 + request[0].slot
                owner[take] = request[2]

        # Gate the budget and start the generator
        admitted = zero_row
        spill_flight = zero_row
        grant = grants.pop(clock, None) if grants else None
        if grant is not None and not clears[clock]:
            admitted = [0] * NUM_CARRIERS
            spill_flight = [0] * NUM_CARRIERS
            index, (peak, parts, _) = grant
            gammas = []

            # Charge the rows and columns of stale carriers at full scale
            marks = 0
            for start, mask in mark_changes:
                if start <= clock:
                    marks = mask
            if marks not in marked_pairs:
                marked_pairs[marks] = stale_pairs(table_pairs, marks)
            pairs = marked_pairs[marks]
            carrying = [carries_pulse(enabled, gamma) for enabled, gamma, _ in parts]

            # Form the spill V and each part's half of the cross term T of every pair
            strength = [gamma[0] ** 2 + gamma[1] ** 2 for _, gamma, _ in parts]
            spills = [[0] * NUM_CARRIERS for _ in range(NUM_CARRIERS)]
            cross = [[0] * NUM_CARRIERS for _ in range(NUM_CARRIERS)]
            for source in range(NUM_CARRIERS):
                for target in range(NUM_CARRIERS):
                    if source == target or not carrying[source]:
                        continue
                    eta, xi = pairs[source][target]
                    spills[source][target] = (strength[source] * (eta + xi)) >> ENERGY_SHIFT
                    if carrying[target]:
                        cross[source][target] = (strength[target] * xi) >> ENERGY_SHIFT
            measured_all = list(injected_bucket[clock - 1]) if clock >= 1 else [0] * NUM_CARRIERS
            limits = [allowance(clock, c) for c in range(NUM_CARRIERS)]
            flights = list(in_flight[clock])
            others = [[source for source in range(NUM_CARRIERS) if source != target] for target in range(NUM_CARRIERS)]

            def spill_at(target, shift):
                return sum((spills[source][target] >> (2 * shift)) + (cross[source][target] >> (2 * shift))
                           for source in others[target])

            def weak(source, target):
                eta, xi = pairs[source][target]
                return eta + xi < WEAK_PAIR_LIMIT

            def weak_spill_at(target, shift):
                return sum(spills[source][target] >> (2 * shift)
                           for source in others[target] if weak(source, target))

            # Test every carrier's room at every shift, with the other parts at the same shift
            shift_range = range(MAX_FRACTION_SHIFT + 1)
            base = [measured_all[target] + flights[target] for target in range(NUM_CARRIERS)]
            neighbour_fits = [[base[target] + spill_at(target, shift) <= limits[target] for shift in shift_range]
                              for target in range(NUM_CARRIERS)]
            weak_fits = [[base[target] + weak_spill_at(target, shift) <= limits[target] for shift in shift_range]
                         for target in range(NUM_CARRIERS)]

            def meets(source, target, shift):
                if neighbour_fits[target][shift]:
                    return True
                return (weak(source, target) and weak_fits[target][shift]
                        and not neighbour_fits[target][MAX_FRACTION_SHIFT])

            # Find each part's own shift, the smallest that fits its own room and meets every neighbour
            own_shifts = [None] * NUM_CARRIERS
            predicts = [0] * NUM_CARRIERS
            for carrier in range(NUM_CARRIERS):
                if not carrying[carrier]:
                    continue
                predicts[carrier] = (strength[carrier] * carriers[carrier].pulse_energy) >> ENERGY_SHIFT
                neighbours = [target for target in others[carrier]
                              if any(pairs[carrier][target]) and parts[target][0]]
                own_shifts[carrier] = next(
                    (shift for shift in shift_range
                     if base[carrier] + (predicts[carrier] >> (2 * shift)) + spill_at(carrier, shift)
                     <= limits[carrier]
                     and all(meets(carrier, target, shift) for target in neighbours)), None)

            # Admit every part that has an own shift at the largest of them
            found = [shift for shift in own_shifts if shift is not None]
            peak_shift = max(found) if found else None
            shifts = [None] * NUM_CARRIERS
            for carrier in range(NUM_CARRIERS):
                _, gamma, _ = parts[carrier]
                if not carrying[carrier]:
                    gammas.append((0, 0))
                    continue
                if own_shifts[carrier] is None:
                    refusal[clock + 1][carrier] = 1
                    gammas.append((0, 0))
                    continue
                shift = peak_shift
                shifts[carrier] = shift
                if shift != 0:
                    refusal[clock + 1][carrier] = 1
                charge = predicts[carrier] >> (2 * shift)
                admitted[carrier] = charge
                retire.setdefault(clock + FLIGHT_CLOCKS, [0] * NUM_CARRIERS)
                retire[clock + FLIGHT_CLOCKS][carrier] += charge
                own_charge.setdefault(peak.clock - PEAK_LATENCY, [0] * NUM_CARRIERS)[carrier] += charge
                gammas.append((shift_toward_zero(gamma[0], shift), shift_toward_zero(gamma[1], shift)))
                result.admissions.append((clock, carrier, shift, gamma))

            # Charge the admitted spill, and hold the spill at the peak's shift while it is in flight
            origin = peak.clock - PEAK_LATENCY
            for target in range(NUM_CARRIERS):
                if peak_shift is None:
                    continue
                admitted_spill = sum(spills[source][target] >> (2 * peak_shift)
                                     for source in others[target] if shifts[source] is not None)
                if shifts[target] is not None:
                    admitted_spill += sum(cross[source][target] >> (2 * peak_shift)
                                          for source in others[target] if shifts[source] is not None)
                admitted_spill = min(CHARGE_MAX, admitted_spill)
                pending = spill_at(target, peak_shift)
                spill_flight[target] += pending
                retire.setdefault(clock + SPILL_FLIGHT_CLOCKS, [0] * NUM_CARRIERS)
                retire[clock + SPILL_FLIGHT_CLOCKS][target] += pending
                spill_feed.setdefault(clock + SPILL_FEED_DELAY, [0] * NUM_CARRIERS)
                spill_feed[clock + SPILL_FEED_DELAY][target] += admitted_spill
                own_charge.setdefault(origin, [0] * NUM_CARRIERS)[target] += admitted_spill
                own_spill.setdefault(origin, [0] * NUM_CARRIERS)[target] += admitted_spill
            pulse = Pulse(grant=clock, slot=peak.slot,
                          sample=2 * (peak.clock - PEAK_LATENCY) + peak.slot,
                          gamma=gammas, kill=next_clears[clock])
            pulses.append(pulse)
            add_taps(pulse)
            result.grants.append((clock, index, peak.clock))

        # Carry the earlier stages' charges of this input clock into the flight window
        if later_stage and clock < n_in and not clears[clock] and any(charges[clock]):
            carried = charges[clock]
            carry_in[clock + CARRY_FIRST - 1] = carried
            carry_out[clock + CARRY_LAST] = carried

        # Feed both buckets from the sample at the tap
        u = clock - FEED_TAP
        live = u >= 0 and not clear_between(u, clock)
        own = own_cancel(u) if 0 <= u < n_in else None
        retire_now = retire.pop(clock, zero_row) if retire else zero_row
        carry_now = carry_in.pop(clock, zero_row) if carry_in else zero_row
        carry_done = carry_out.pop(clock, zero_row) if carry_out else zero_row
        spill_now = spill_feed.pop(clock, zero_row) if spill_feed else zero_row
        # Form the allowance and the leak cap, which hold their values in a clock with clear
        source = clock - 3
        if source < 0 or clear_between(source, clock - 1):
            limits = zero_row
            cap_limits = zero_row
        else:
            limits = [min(BUCKET_MAX, (level * scale) >> ALLOWANCE_SHIFT)
                      for level, scale in zip(slow_held[source], factor)]
            cap_limits = [min(BUCKET_MAX, (level * scale) >> ALLOWANCE_SHIFT)
                          for level, scale in zip(meter[source], factor)]
        allowances[clock] = limits
        caps[clock] = cap_limits
        if clears[clock]:
            retire.clear()
            carry_in.clear()
            carry_out.clear()
            spill_feed.clear()
            continue
        if live and u < n_in:
            energy_row = energies[u]
            if later_stage:
                measured_row = [
                    (parts[0][0] + cancel_i[0]) ** 2 + (parts[0][1] + cancel_q[0]) ** 2
                    + (parts[1][0] + cancel_i[1]) ** 2 + (parts[1][1] + cancel_q[1]) ** 2 + spill + fed
                    for parts, cancel_i, cancel_q, spill, fed
                    in zip(own, earlier_i[u], earlier_q[u], earlier_spill[u], spill_now)]
            elif own is not zero_cancel:
                measured_row = [parts[0][0] ** 2 + parts[0][1] ** 2 + parts[1][0] ** 2 + parts[1][1] ** 2 + fed
                                for parts, fed in zip(own, spill_now)]
            else:
                measured_row = spill_now
        else:
            energy_row = zero_row
            measured_row = spill_now

        # Step the meters, the allowance pipeline and the injected bucket
        buckets = carrier_bucket[clock]
        fasts = fast_meter[clock]
        spents = spend[clock]

        def exact(name, values, shift, meters=None):
            mask = (1 << shift) - 1
            leaks = []
            rems = []
            cars = []
            for c, value in enumerate(values):
                level = value if meters is None else meters[c]
                # The meters drop the carry at a shift of zero too, the bucket's signed sum does not
                dropped = level == 0 or (meters is None and shift == 0)
                carry = 0 if dropped else car[name][clock][c]
                leaks.append((value >> shift) + carry)
                total = (rem[name][clock][c] & mask) + (value & mask)
                cars.append(total >> shift)
                rems.append(total & mask)
            rem[name][clock + 1] = rems
            car[name][clock + 1] = cars
            return leaks

        p_leak = exact("P", buckets, leak)
        q_leak = exact("Q", fasts, short_leak)
        k_leak = exact("K", spents, short_leak)
        bases = [cap if sel else bucket for cap, sel, bucket in zip(cap_limits, capped[clock], injected_bucket[clock])]
        b_leak = exact("B", bases, leak, injected_bucket[clock])
        carrier_bucket[clock + 1] = [min(BUCKET_MAX, bucket - lk + energy)
                                     for bucket, lk, energy in zip(buckets, p_leak, energy_row)]
        slow_held[clock + 1] = buckets
        fast_meter[clock + 1] = [min(BUCKET_MAX, fast - lk + energy)
                                 for fast, lk, energy in zip(fasts, q_leak, energy_row)]
        scaled = [fast << meter_scale for fast in fasts]
        meter[clock + 1] = [min(bucket, level + (level >> FAST_MARGIN_SHIFT))
                            for bucket, level in zip(buckets, scaled)]
        spend[clock + 1] = [min(BUCKET_MAX, spent - lk + measured)
                            for spent, lk, measured in zip(spents, k_leak, measured_row)]
        room[clock + 1] = [min(limit >> ROOM_SHIFT, max(limit >> hold_bits, spent))
                           for limit, spent in zip(limits, spents)]
        hold[clock + 1] = [max(0, limit - max(held, 1)) for limit, held in zip(limits, room[clock])]
        capped[clock + 1] = [cap < bucket <= limit + (limit >> ROOM_SHIFT) for cap, bucket, limit
                             in zip(cap_limits, injected_bucket[clock], limits)]

        # Hold the bucket at the level set from the allowance a clock earlier
        injected_bucket[clock + 1] = [max(min(BUCKET_MAX, bucket - lk + measured), held)
                                      for bucket, lk, measured, held
                                      in zip(injected_bucket[clock], b_leak, measured_row, hold[clock])]
        flights = in_flight[clock]
        if (admitted is zero_row and spill_flight is zero_row and carry_now is zero_row
                and retire_now is zero_row and carry_done is zero_row):
            in_flight[clock + 1] = flights
        else:
            in_flight[clock + 1] = [flight + admit + spill + carried - retired - done
                                    for flight, admit, spill, carried, retired, done
                                    in zip(flights, admitted, spill_flight, carry_now, retire_now, carry_done)]

    # Find the input clocks whose output leaves live, each in clock u + FEED_TAP + 1
    first = 0
    last = min(n_in, clocks - 1 - FEED_TAP)
    if last > first:
        feed = np.arange(first, last)
        live = clear_count[feed + FEED_TAP + 1] - clear_count[feed] == 0
        feed = feed[live]
    else:
        feed = np.zeros(0, np.int64)
    target = feed + FEED_TAP + 1

    # Upconvert, subtract and register the output
    if len(feed):
        cancel = np.array([own_rows[u] for u in feed.tolist()], np.int64)
        cancel_i = cancel[..., 0]
        cancel_q = cancel[..., 1]
        cos, sin = sincos(inputs.phase[feed])
        up_i = cancel_i * cos - cancel_q * sin
        up_q = cancel_i * sin + cancel_q * cos
        group0 = (inputs.group[feed] == 0)[:, :, None]
        total_i = up_i.sum(axis=1)
        total_q = up_q.sum(axis=1)
        total0_i = np.where(group0, up_i, 0).sum(axis=1)
        total0_q = np.where(group0, up_q, 0).sum(axis=1)
        out.ci[target] = saturate(inputs.ci[feed] + cancel_i, CANCEL_W)
        out.cq[target] = saturate(inputs.cq[feed] + cancel_q, CANCEL_W)
        out.xi[target] = saturate(inputs.xi[feed] - ((total_i + (1 << 14)) >> 15), SAMPLE_W)
        out.xq[target] = saturate(inputs.xq[feed] - ((total_q + (1 << 14)) >> 15), SAMPLE_W)
        out.x0i[target] = saturate(inputs.x0i[feed] - ((total0_i + (1 << 14)) >> 15), SAMPLE_W)
        out.x0q[target] = saturate(inputs.x0q[feed] - ((total0_q + (1 << 14)) >> 15), SAMPLE_W)
        if stage == 0:
            out.rxi[target], out.rxq[target] = inputs.xi[feed], inputs.xq[feed]
            out.rx0i[target], out.rx0q[target] = inputs.x0i[feed], inputs.x0q[feed]
        else:
            out.rxi[target], out.rxq[target] = inputs.rxi[feed], inputs.rxq[feed]
            out.rx0i[target], out.rx0q[target] = inputs.rx0i[feed], inputs.rx0q[feed]
        if not last_stage:
            # Add this stage's charges, which are all made before the clock that reads them
            mine_charge = np.array([own_charge.get(u, zero_row) for u in feed.tolist()], np.int64)
            mine_spill = np.array([own_spill.get(u, zero_row) for u in feed.tolist()], np.int64)
            carried_charge = inputs.charge[feed] if later_stage else 0
            carried_spill = inputs.spill[feed] if later_stage else 0
            out.charge[target] = np.minimum(CHARGE_MAX, carried_charge + mine_charge)
            out.spill[target] = np.minimum(CHARGE_MAX, carried_spill + mine_spill)
        out.phase[target] = inputs.phase[feed]
        out.energy[target] = inputs.energy[feed]
        out.enable[target] = inputs.enable[feed]
        out.group[target] = inputs.group[feed]

    result.pulses = pulses
    if keep_state:
        result.state = {name: np.array(rows, dtype=object).reshape(clocks + 2, NUM_CARRIERS) for name, rows in (
            ("slow", carrier_bucket), ("fast", fast_meter), ("meter", meter), ("allowance", allowances),
            ("hold", hold), ("bucket", injected_bucket), ("spend", spend), ("room", room), ("slow_held", slow_held),
            ("cap", caps), ("capped", capped))}
    result.drop = drop[:clocks]
    result.refusal = refusal[:clocks]
    return result


class CfrCancelModel:
    """One stage's cancellation in the clock domain of its input bus.

    The input bus holds per clock u: x and x0 (N, 2) complex, and per carrier
    phase (C, N, 2), energy (C, N), enable (C, N), group (C, N) and the
    cancellation of the earlier stages (C, N, 2) complex. The output holds the
    same fields for the same clock u; the stage adds stage_latency() clocks.
    run_stage() does the work, with no soft reset and the carriers' own pulse tables.
    """

    def __init__(self, stage, peak_latency, stage_cfg, carrier_cfgs, pulse_tables, spill_table=None,
                 stale_marks=None):
        if peak_latency != PEAK_LATENCY:
            raise ValueError(f"the stage model is built for PEAK_LATENCY {PEAK_LATENCY}")
        self.stage = stage
        self.cfg = stage_cfg
        self.carriers = carrier_cfgs
        self.tables = [np.asarray(table, dtype=np.int64).tolist() for table in pulse_tables]
        self.spill_table = spill_table
        self.stale_marks = stale_marks

    def run(self, bus, peaks):
        clocks = np.asarray(bus["x"]).shape[0]
        total = clocks + STAGE_LATENCY + 2
        inputs = StageBus.from_bus(bus)
        result = run_stage(self.stage, inputs, peaks, self.cfg, self.carriers, lambda clock: self.tables,
                           np.zeros(total, bool), total, spill_table=self.spill_table,
                           stale_marks=self.stale_marks, keep_state=False)
        out = result.out.to_bus(bus, STAGE_LATENCY, clocks)

        # List the events by the clock of their strobe
        events = StageEvents()
        owners = result.owners
        events.drops = [(int(clock), int(group)) for clock, group in np.argwhere(result.drop)]
        events.refusals = [(int(clock), int(carrier)) for clock, carrier in np.argwhere(result.refusal)]
        events.grants = [(clock, unit, owners[record]) for clock, unit, record in result.grants]
        for clock, carrier, shift, gamma in result.admissions:
            events.admitted.append((clock, carrier, shift_toward_zero(gamma[0], shift),
                                    shift_toward_zero(gamma[1], shift)))
            if shift:
                events.fractions.append((clock, carrier, shift))
        return out, events
