"""CFR model checks without a simulator"""

import logging

import numpy as np

from model.cfr_cancel import (BUCKET_MAX, FEED_TAP, StageBus, fast_leak, hold_shift, run_stage,
                              shift_toward_zero)
from model.cfr_peak import PEAK_LATENCY, PeakRecord, detect, split
from model.config import NUM_CARRIERS, CarrierConfig, CfrStageConfig
from signals import pulse_energy, pulse_half
from test_cfr_gate import check_drop, check_split, drop_case, split_case

LOG = logging.getLogger("cfr_model")


def stage_run(stage, inputs, peaks, settings, carriers, tables, clocks):
    return run_stage(stage, inputs, peaks, settings, carriers, lambda clock: tables, np.zeros(clocks, bool),
                     clocks)


def test_split_example():
    """The worked example of the group split: group 0 takes the whole residual it was refused."""
    print("split of a stage 1 peak whose group 0 part was refused in stage 0")
    owner, part0, part1 = split(120, 0, complex(850, 0), complex(500, 0), complex(1000, 0), complex(500, 0))
    assert (owner, part0, part1) == (0, complex(120, 0), 0j)


def test_split_stage0():
    """Without earlier cancellation the parts follow the share and the owner holds at least half."""
    rng = np.random.default_rng(7)
    print("split of 2,000 random stage 0 peaks")
    for _ in range(2000):
        sample = complex(*rng.integers(-30000, 30000, 2))
        sample0 = complex(*rng.integers(-30000, 30000, 2))
        alpha_i, alpha_q = (int(v) for v in rng.integers(-20000, 20000, 2))
        if alpha_i == 0 and alpha_q == 0:
            continue
        owner, part0, part1 = split(alpha_i, alpha_q, sample, sample0)
        total = abs(sample) ** 2
        share = min(max((sample0 * np.conj(sample)).real / total, 0.0), 1.0) if total else 0.0
        assert abs(part0.real - alpha_i * share) <= 1 and abs(part0.imag - alpha_q * share) <= 1
        assert part0 + part1 == complex(alpha_i, alpha_q)
        larger = alpha_i if abs(alpha_i) >= abs(alpha_q) else alpha_q
        owned = (part0 if owner == 0 else part1)
        owned = owned.real if abs(alpha_i) >= abs(alpha_q) else owned.imag
        assert 2 * owned * np.sign(larger) >= abs(larger)


def test_split_clipped():
    """Each part lies between zero and the excess, whatever the earlier cancellation."""
    rng = np.random.default_rng(8)
    print("split of 2,000 random later-stage peaks")
    for _ in range(2000):
        raw = complex(*rng.integers(-30000, 30000, 2))
        raw0 = complex(*rng.integers(-30000, 30000, 2))
        sample = raw - complex(*rng.integers(-8000, 8000, 2))
        sample0 = raw0 - complex(*rng.integers(-8000, 8000, 2))
        alpha_i, alpha_q = (int(v) for v in rng.integers(-20000, 20000, 2))
        if alpha_i == 0 and alpha_q == 0:
            continue
        _, part0, part1 = split(alpha_i, alpha_q, sample, sample0, raw, raw0)
        for value, limit in ((part0.real, alpha_i), (part0.imag, alpha_q), (part1.real, alpha_i),
                             (part1.imag, alpha_q)):
            assert min(0, limit) <= value <= max(0, limit)


def test_fraction_rounding():
    """The charge example of the budget gate: (-9, -3) at eps 7680 and a quarter."""
    print("fraction of a small coefficient")
    predict = ((9 ** 2 + 3 ** 2) * 7680) >> 10
    assert predict == 675
    assert (shift_toward_zero(-9, 2), shift_toward_zero(-3, 2)) == (-2, 0)
    assert predict >> 4 == 42


def meter_bus(clocks, energies):
    bus = StageBus.zeros(clocks)
    bus.energy[:, 0] = energies
    bus.enable[:, 0] = 1
    return bus


def test_meters_after_drop():
    """The allowance follows a 10 dB drop within a few fast time constants, and the bucket holds."""
    leak = 8
    clocks = 12 << leak
    drop = 8 << leak
    energies = np.where(np.arange(clocks) < drop, 1_000_000, 100_000)
    carriers = [CarrierConfig(evm_budget=0x0666, cfr_weight=0x8000, pulse_energy=1024)
                for _ in range(NUM_CARRIERS)]
    settings = CfrStageConfig(share=0xFFFF, leak_shift=leak)
    print(f"meters of a quiet carrier over {clocks} clocks with a 10 dB drop in clock {drop}")
    result = stage_run(0, meter_bus(clocks, energies), [], settings, carriers, None, clocks)
    state = result.state
    tap = FEED_TAP
    slow, fast, meter, hold, bucket = (np.array(state[name][:, 0], dtype=float)
                                       for name in ("slow", "fast", "meter", "hold", "bucket"))
    assert np.all(bucket >= 0) and np.all(slow <= BUCKET_MAX)

    # Steady state before the drop
    before = drop + tap - 1
    assert abs(slow[before] / (1_000_000 << leak) - 1) < 0.01
    assert abs(fast[before] * (1 << (leak - fast_leak(leak))) / (1_000_000 << leak) - 1) < 0.01
    assert meter[before] <= slow[before - 1]

    # Settle the combined meter at 1.25 times the new level within eight fast time constants
    settled = drop + tap + 8 * (1 << fast_leak(leak))
    target = 100_000 << leak
    print(f"in clock {settled}: slow meter {slow[settled] / target:.2f}, combined {meter[settled] / target:.2f} "
          "times the new level")
    assert abs(meter[settled] / (1.25 * target) - 1) < 0.02
    assert slow[settled] > 1.5 * target

    # Check the saved room, the hold level and that the bucket sits on it
    for clock in range(10, clocks):
        allowance = int(state["allowance"][clock - 1, 0])
        spent = int(state["spend"][clock - 1, 0])
        room = min(allowance >> 3, max(allowance >> hold_shift(leak), spent))
        assert state["room"][clock, 0] == room, f"saved room in clock {clock}"
        assert state["hold"][clock, 0] == max(0, allowance - max(int(state["room"][clock - 1, 0]), 1))
        assert state["bucket"][clock + 1, 0] >= state["hold"][clock, 0]


def spec_meter(slow, fast, leak):
    """M_c of the next clock from P_c and Q_c, as the budget gate specifies it."""
    short = leak - 2 if leak >= 2 else 0
    scaled = fast * 2 ** (leak - short)
    return min(slow, scaled + scaled // 4)


def test_meter_rule_every_leak():
    """The combined meter takes the fast meter with a margin of a quarter, at every leak shift."""
    clocks = 700
    index = np.arange(clocks)
    energies = np.where(index < 250, 3_000_000, np.where(index < 450, 40_000_000, 250_000))
    carriers = [CarrierConfig(evm_budget=0x0666, cfr_weight=0x8000, pulse_energy=1024)
                for _ in range(NUM_CARRIERS)]
    for leak in range(32):
        settings = CfrStageConfig(share=0xFFFF, leak_shift=leak)
        state = stage_run(0, meter_bus(clocks, energies), [], settings, carriers, None, clocks).state
        slow, fast, meter = (state[name][:, 0].tolist() for name in ("slow", "fast", "meter"))
        mismatches = [clock for clock in range(clocks)
                      if meter[clock + 1] != spec_meter(slow[clock], fast[clock], leak)]
        fast_clocks = sum(1 for clock in range(clocks) if meter[clock + 1] < slow[clock])
        print(f"leak shift {leak}: {clocks} clocks, meter below the slow meter in {fast_clocks}, "
              f"{len(mismatches)} mismatches")
        assert not mismatches, f"leak shift {leak}: meter differs first in clock {mismatches[0] + 1}"

        # Check that the drop reaches the fast meter where its time constant is short
        if 1 <= leak <= 8:
            assert fast_clocks > 0, f"leak shift {leak}: the meter never took the fast meter"


def test_allowance_after_clear():
    """The allowance reads zero for three clocks after a clear, and the hold level one clock."""
    leak = 6
    clocks = 800
    clear_clock = 600
    carriers = [CarrierConfig(evm_budget=0x0666, cfr_weight=0x8000, pulse_energy=1024)
                for _ in range(NUM_CARRIERS)]
    settings = CfrStageConfig(share=0xFFFF, leak_shift=leak)
    clear = np.zeros(clocks, bool)
    clear[clear_clock] = True
    print(f"clear in clock {clear_clock} of a steady carrier")
    result = run_stage(0, meter_bus(clocks, np.full(clocks, 1_000_000)), [], settings, carriers, None, clear,
                       clocks)
    state = result.state
    assert state["allowance"][clear_clock - 1, 0] > 0 and state["meter"][clear_clock, 0] > 0
    for clock in range(clear_clock + 1, clear_clock + 4):
        assert state["allowance"][clock, 0] == 0, f"allowance in clock {clock}"
    assert state["hold"][clear_clock + 1, 0] == 0 and state["bucket"][clear_clock + 1, 0] == 0
    assert state["room"][clear_clock + 1, 0] == 0 and state["spend"][clear_clock + 1, 0] == 0


GATE_REGISTERS = ("slow", "slow_held", "fast", "meter", "allowance", "cap", "capped", "hold", "bucket",
                  "spend", "room")
GRANT_CLOCKS = 12
SPILL_FEED_CLOCKS = 3


class ExactLeak:
    """Leak of one meter with its remainder and carry."""

    def __init__(self, shift):
        self.shift = shift
        self.mask = (1 << shift) - 1
        self.rest = 0
        self.carry = 0

    def __call__(self, meter, base):
        amount = (base >> self.shift) + (self.carry if meter else 0)
        total = (self.rest & self.mask) + (base & self.mask)
        self.carry = total >> self.shift
        self.rest = total & self.mask
        return amount


def spec_gate(leak, factor, energy, cancel, spill, clear, clocks):
    """Gate registers of one carrier in clocks 0 to clocks + 1, from the budget gate rules.

    energy and cancel are indexed by input clock, spill by the clock in which it enters the bucket.
    """
    tap = PEAK_LATENCY + 37
    short = leak - 2 if leak >= 2 else 0
    level_shift = max(3, min(6, leak - 5), leak - 8)
    top = (1 << 48) - 1
    rows = {name: [0] * (clocks + 2) for name in GATE_REGISTERS}
    slow, held, fast, meter, allowance, cap, capped, hold, bucket, spend, room = (
        rows[name] for name in GATE_REGISTERS)
    cleared = [bool(value) for value in clear] + [False] * (clocks + 2 - len(clear))
    leaks = {}

    for t in range(clocks + 2):
        # Take the allowance and leak cap from three clocks back, zero after reset or clear
        if t >= 3 and not any(cleared[t - 3:t]):
            allowance[t] = min(top, (held[t - 3] * factor) >> 30)
            cap[t] = min(top, (meter[t - 3] * factor) >> 30)
        if t == clocks + 1:
            break

        # Restart every meter with its remainder after a clear
        if not leaks:
            leaks = {name: ExactLeak(shift) for name, shift in
                     (("slow", leak), ("fast", short), ("bucket", leak), ("spend", short))}
        if cleared[t]:
            leaks = {}
            continue

        # Feed a sample only if no clear fell between its entry and its feed
        u = t - tap
        fed = u >= 0 and not any(cleared[u:t + 1])
        feed = energy[u] if fed else 0
        spent = (cancel[u] if fed else 0) + spill[t]

        # Load the meters
        slow[t + 1] = min(top, max(0, slow[t] - leaks["slow"](slow[t], slow[t]) + feed))
        fast[t + 1] = min(top, max(0, fast[t] - leaks["fast"](fast[t], fast[t]) + feed))
        held[t + 1] = slow[t]
        scaled = fast[t] << (leak - short)
        meter[t + 1] = min(slow[t], scaled + (scaled >> 2))

        # Load the bucket and spend meter
        capped[t + 1] = int(cap[t] < bucket[t] <= allowance[t] + (allowance[t] >> 3))
        base = cap[t] if capped[t] else bucket[t]
        level = min(top, max(0, bucket[t] - leaks["bucket"](bucket[t], base) + spent))
        bucket[t + 1] = max(level, hold[t])
        spend[t + 1] = min(top, max(0, spend[t] - leaks["spend"](spend[t], spend[t]) + spent))

        # Load the saved room and hold level
        room[t + 1] = min(allowance[t] >> 3, max(allowance[t] >> level_shift, spend[t]))
        hold[t + 1] = max(0, allowance[t] - max(room[t], 1))
    return rows


def gate_mismatches(label, state, expected, carrier, clocks):
    """The first clock of every register in which the model leaves the rule."""
    found = []
    for name in GATE_REGISTERS:
        model = state[name][:clocks, carrier].tolist()
        for clock, (seen, wanted) in enumerate(zip(model, expected[name][:clocks])):
            if seen != wanted:
                found.append(f"{label}, carrier {carrier}: {name} in clock {clock} is {seen}, "
                             f"the rule gives {wanted}")
                break
    return found


def report_mismatches(failures):
    for line in failures[:40]:
        print(line)
    assert not failures, f"{len(failures)} gate registers leave the rule, first: {failures[0]}"


def stepped_energies(clocks, seed):
    """Energies of the four carriers by input clock, with steps, a deep drop and sparse small values."""
    rng = np.random.default_rng(seed)
    index = np.arange(clocks)
    sparse = (rng.random(clocks) < 0.3).astype(np.int64) * rng.integers(1, 3, clocks)
    energies = np.zeros((clocks, NUM_CARRIERS), np.int64)
    energies[:, 0] = np.select([index < 120, index < 260, index < 360, index < 520, index < 600],
                               [sparse, 40_000_000, 3, sparse, 2_000_000], 500)
    energies[:, 1] = np.where((index // 40) % 2 == 0, rng.integers(0, 6, clocks), 0)
    energies[:, 2] = np.select([index < 200, index < 300], [1, 900_000_000], 20)
    energies[:, 3] = np.where(index < 330, rng.integers(0, 400, clocks), sparse)
    return energies


def gate_carriers(budgets, tables=None):
    return [CarrierConfig(enable=True, evm_budget=budget, cfr_weight=0x4000,
                          pulse_energy=1024 if tables is None else pulse_energy(tables[index]))
            for index, budget in enumerate(budgets)]


def test_gate_registers_every_leak():
    """Every gate register follows the budget gate rules at every leak shift, across steps and a clear."""
    clocks = 720
    clear_clock = 400
    budgets = (0x0666, 0x2000, 0xFFFF, 0x0100)
    share = 0xFFFF
    factors = [(budget ** 2 * share) >> 16 for budget in budgets]
    energies = stepped_energies(clocks, seed=29)
    bus = StageBus.zeros(clocks)
    bus.energy[:] = energies
    bus.enable[:] = 1
    clear = np.zeros(clocks, bool)
    clear[clear_clock] = True
    quiet = [0] * (clocks + 2)
    print(f"gate registers over {clocks} clocks with a clear in clock {clear_clock}, leak shifts 0 to 31")

    failures = []
    for leak in range(32):
        settings = CfrStageConfig(share=share, leak_shift=leak)
        state = run_stage(0, bus, [], settings, gate_carriers(budgets), None, clear, clocks).state
        small = capped = 0
        for carrier in range(NUM_CARRIERS):
            expected = spec_gate(leak, factors[carrier], energies[:, carrier].tolist(), quiet, quiet, clear,
                                 clocks)
            capped += sum(expected["capped"][:clocks])
            small += sum(1 for slow, allowance in zip(expected["slow"][:clocks], expected["allowance"])
                         if 0 < slow < 1 << leak and 0 < allowance < 1 << leak)
            failures += gate_mismatches(f"leak shift {leak}", state, expected, carrier, clocks)
        print(f"leak shift {leak}: {small} carrier clocks with the slow meter and allowance below 2**{leak}, "
              f"capped leak in {capped}, {len(failures)} mismatches so far")
    report_mismatches(failures)


def gate_peaks(rng, clocks, clear_clock):
    """Peak records of random size, phase and slot, none near the clear."""
    peaks = []
    clock = PEAK_LATENCY + 60
    while clock < clocks - PEAK_LATENCY - 100:
        # Keep peaks away from the clear, which would hide spill that already entered the buckets from out.spill
        if not clear_clock - 60 <= clock <= clear_clock + 5:
            size = np.exp(rng.uniform(np.log(4), np.log(400), 2))
            angle = rng.uniform(0, 2 * np.pi, 2)
            parts = tuple((int(s * np.cos(a)), int(s * np.sin(a))) for s, a in zip(size, angle))
            owner = 0 if abs(complex(*parts[0])) >= abs(complex(*parts[1])) else 1
            peaks.append(PeakRecord(clock=clock, slot=int(rng.integers(0, 2)), owner=owner, alpha=parts))
        clock += int(rng.integers(3, 20))
    return peaks


def test_bucket_registers_with_peaks():
    """The bucket and spend meter follow the rules with cancellation and spill, at every leak shift.

    The bucket inputs come from the stage output: the cancellation energy of input clock u from out.cancel
    of clock u + STAGE_LATENCY, and the spill of a peak from out.spill of its sample.
    """
    clocks = 1000
    clear_clock = 760
    latency = PEAK_LATENCY + 38
    rng = np.random.default_rng(31)
    budgets = (0x0666, 0x2000, 0x0400, 0xFFFF)
    share = 0xC000
    factors = [(budget ** 2 * share) >> 16 for budget in budgets]
    tables = [pulse_half(bandwidth) for bandwidth in (40e6, 20e6, 40e6, 20e6)]
    carriers = gate_carriers(budgets, tables)
    spill_table = [[(0, 0)] * NUM_CARRIERS for _ in range(NUM_CARRIERS)]
    for (source, target), entry in {(0, 1): (300, 40), (1, 0): (260, 30), (1, 2): (120, 20), (2, 1): (90, 10),
                                    (2, 3): (200, 100), (3, 2): (60, 5)}.items():
        spill_table[source][target] = entry

    # Build steps in every carrier and a gap in the enable of carrier 3
    index = np.arange(clocks)
    energies = np.stack([np.where(index < 150, 2_000_000, 60_000), np.where(index < 400, 9_000_000, 500_000),
                         rng.integers(0, 300_000, clocks), np.where(index < 250, 5, 4_000_000)], axis=1)
    bus = StageBus.zeros(clocks)
    bus.energy[:] = energies
    bus.enable[:] = 1
    bus.enable[600:640, 3] = 0
    bus.group[:] = (0, 0, 1, 1)
    clear = np.zeros(clocks, bool)
    clear[clear_clock] = True
    peaks = gate_peaks(rng, clocks, clear_clock)
    print(f"bucket and spend meter over {clocks} clocks, {len(peaks)} peaks, clear in clock {clear_clock}")

    failures = []
    for leak in range(32):
        settings = CfrStageConfig(share=share, leak_shift=leak)
        result = run_stage(0, bus, peaks, settings, carriers, lambda clock: tables, clear, clocks,
                           spill_table=spill_table)

        # Derive the bucket inputs from the output bus
        out = result.out
        measured = (out.ci.astype(object) ** 2 + out.cq.astype(object) ** 2).sum(axis=2)
        cancel = np.zeros((clocks + 2, NUM_CARRIERS), dtype=object)
        cancel[:clocks - latency] = measured[latency:]
        spill = np.zeros((clocks + 2, NUM_CARRIERS), dtype=object)
        for peak in peaks:
            spill[peak.clock + GRANT_CLOCKS + SPILL_FEED_CLOCKS] = out.spill[peak.clock - PEAK_LATENCY + latency]

        capped = above = 0
        for carrier in range(NUM_CARRIERS):
            expected = spec_gate(leak, factors[carrier], energies[:, carrier].tolist(),
                                 cancel[:, carrier].tolist(), spill[:, carrier].tolist(), clear, clocks)
            capped += sum(expected["capped"][:clocks])
            above += sum(1 for clock in range(1, clocks)
                         if expected["bucket"][clock] > expected["hold"][clock - 1])
            failures += gate_mismatches(f"leak shift {leak}", result.state, expected, carrier, clocks)
        print(f"leak shift {leak}: {int((cancel != 0).sum())} carrier clocks with cancellation, "
              f"{int((spill != 0).sum())} with spill, bucket above the hold level in {above}, capped leak in "
              f"{capped}, {int(result.refusal.sum())} refusals, {len(failures)} mismatches so far")
    report_mismatches(failures)


def test_credit_after_drop_model():
    """The power drop case of the RTL test on the model."""
    case = drop_case()
    print(f"model of the drop case, {case.clocks} clocks, {len(case.peaks)} peaks")
    result = stage_run(0, case.inputs, list(case.peaks.values()), case.settings[0], case.carriers,
                       case.tables, case.clocks)
    check_drop(LOG, case, result.out, result.refusal)


def test_credit_after_drop_two_stages_model():
    """The two-stage power drop case of the RTL test on the model."""
    case = drop_case(stages=2, share=0x8000)
    print(f"model of the two-stage drop case, {case.clocks} clocks, {len(case.peaks)} peaks per stage")
    model0 = stage_run(0, case.inputs, list(case.peaks.values()), case.settings[0], case.carriers, case.tables,
                       case.clocks)
    model1 = stage_run(1, model0.out, list(case.second.values()), case.settings[1], case.carriers, case.tables,
                       case.clocks)
    check_drop(LOG, case, model1.out, model0.refusal + model1.refusal)


def test_refused_group_model():
    """The refused group case of the RTL test on the detector and stage models."""
    case = split_case()
    inputs, clocks = case.inputs, case.clocks
    print(f"model of the refused group case, {clocks} clocks")
    records0 = detect(inputs.xi + 1j * inputs.xq, inputs.x0i + 1j * inputs.x0q, case.thresholds[0], 8)
    model0 = stage_run(0, inputs, records0, case.settings[0], case.carriers, case.tables, clocks)
    middle = model0.out
    records1 = detect(middle.xi + 1j * middle.xq, middle.x0i + 1j * middle.x0q, case.thresholds[1], 8,
                      middle.rxi + 1j * middle.rxq, middle.rx0i + 1j * middle.rx0q)
    model1 = stage_run(1, middle, records1, case.settings[1], case.carriers, case.tables, clocks)
    print(f"records: stage 0 {len(records0)}, stage 1 {len(records1)}")
    drop_count = int(model0.drop.sum() + model1.drop.sum())
    check_split(LOG, case, middle, model1.out, records0, drop_count, (model0.refusal, model1.refusal))
