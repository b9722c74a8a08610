"""CFR model checks without a simulator"""

import logging

import numpy as np

from model.cfr_cancel import (BUCKET_MAX, FEED_TAP, StageBus, fast_leak, hold_shift, run_stage,
                              shift_toward_zero)
from model.cfr_peak import detect, split
from model.config import NUM_CARRIERS, CarrierConfig, CfrStageConfig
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
        assert state["hold"][clock, 0] == max(0, allowance - int(state["room"][clock - 1, 0]))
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
