"""Steady traffic on two pairs of adjacent carriers through both stages"""

import time
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, carries_pulse, coefficient, hold_shift, run_stage
from model.cfr_peak import PEAK_LATENCY
from model.config import NUM_CARRIERS, PULSE_HALF, CarrierConfig
from harness import Bench, stage_sources
from signals import SAMPLE_RATE, CarrierPlan, evm, make_inputs, pulse_energy
from test_cfr import EVM_MARGIN, cfg_words, compare, compare_events, stage_settings, static_table
from test_cfr_spill import band_evm, spill_table

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY

# Four 20 MHz carriers 1 MHz apart at their edges, carriers 2 and 3 in group 1, composite rms about 8,400
PLANS = [
    CarrierPlan(offset_hz=-42e6, bandwidth_hz=20e6, rms=4200, group=0),
    CarrierPlan(offset_hz=-21e6, bandwidth_hz=20e6, rms=4200, group=0),
    CarrierPlan(offset_hz=21e6, bandwidth_hz=20e6, rms=4200, group=1),
    CarrierPlan(offset_hz=42e6, bandwidth_hz=20e6, rms=4200, group=1),
]
WEIGHT = 0x4000
BUDGET = 0x0666

# Shipped settings of both stages, thresholds 8.2 dB above the composite rms
THRESHOLD = 21_500
PULSE_LEN = 8
LEAK = 14
SHARE = 0xCCCC
THRESHOLD_OFF = 0xFFFF

# Parts are counted in windows of the decision clock
# Small peaks pass even a locked gate, because their whole spill fits a quiet neighbour's room, so the
# check counts only the parts that such a neighbour can take as a fraction alone.
WINDOW = 60_000
WINDOWS = 2
LATE_START = 40_000
LATE_WINDOWS = 2

# A stage fails a window when some carrier has no room in this share of its clocks or more
NO_ROOM_LIMIT = 0.10

# Limit that the specification gives for this plan at leak shifts 8 to 14 and any carrier power
# The allowance follows the slow meter and every leak is exact, so a carrier runs out of room only where
# its own cancellation and spill have filled it, not whenever the fast meter dips.
NO_ROOM_SPEC = 0.03

# Plan with a faint carrier 3 beside carrier 2, thresholds 8.2 dB above the composite rms of about 7,300
WEAK_THRESHOLD = 18_800
WEAK_RMS = 20
FAINT_RMS = 50
FAINT_BUDGET = 0x028F

# A later window must admit at least this share of the parts of the first window
# From reset the slow meter still rises for about 2^lambda clocks and the hold level leaves at most an
# eighth of an allowance unspent, so at steady power no later window has less budget than the first.
# The half allows for the spread in the number of peaks.
KEEP_SHARE = 0.5


@dataclass
class AdjacentCase:
    start: int = 0
    windows: int = WINDOWS
    leak: int = LEAK
    threshold: int = THRESHOLD
    budget: int = BUDGET
    weak_rms: float = None
    settle: int = 0
    first_checked: int = 1
    no_room_limit: float = NO_ROOM_LIMIT
    keep_share: float = 0.0

    @property
    def origin(self):
        return self.start + self.settle

    @property
    def clocks(self):
        return self.origin + self.windows * WINDOW + 2 * LATENCY + 100

    @property
    def plans(self):
        if self.weak_rms is None:
            return PLANS
        return PLANS[:3] + [replace(PLANS[3], rms=self.weak_rms)]


def settled(leak):
    """Case from reset at a short leak, checked from the clock at which the slow meter has settled.

    After 2^(lambda + 3) clocks the slow meter is within e^-8 of its level, so one window from there is
    at steady power.
    """
    return AdjacentCase(windows=1, leak=leak, settle=1 << (leak + 3), first_checked=0,
                        no_room_limit=NO_ROOM_SPEC)


def weak_case(weak_rms=WEAK_RMS, budget=BUDGET):
    """Case with the faint carrier 3 at leak shift 14, whose allowance lies below 2^14."""
    return AdjacentCase(threshold=WEAK_THRESHOLD, budget=budget, weak_rms=weak_rms, no_room_limit=NO_ROOM_SPEC,
                        keep_share=KEEP_SHARE)


def hann_half(bandwidth_hz):
    """Hann-windowed sinc of the carrier's bandwidth, unity (16384) at the centre, entries 0 to 31."""
    offsets = np.arange(PULSE_HALF)
    window = np.hanning(2 * PULSE_HALF + 1)[PULSE_HALF:2 * PULSE_HALF]
    shape = np.sinc(bandwidth_hz / SAMPLE_RATE * offsets) * window
    return np.clip(np.round(shape * 16384), -32768, 32767).astype(np.int64)


def window_counts(events, start, windows):
    """Events per window of WINDOW clocks from start, by the clock of each event."""
    counts = np.zeros(windows, np.int64)
    for clock in events:
        index = (clock - start) // WINDOW
        if 0 <= index < windows:
            counts[index] += 1
    return counts


def no_room_shares(model, start, windows):
    """Share of the clocks t of every window in which some carrier has B(t - 1) >= Z(t)."""
    shares = []
    for index in range(windows):
        first = max(1, start + index * WINDOW)
        last = start + (index + 1) * WINDOW
        bucket = model.state["bucket"][first - 1:last - 1].astype(np.int64)
        allowance = model.state["allowance"][first:last].astype(np.int64)
        shares.append(float(np.mean((bucket >= allowance).any(axis=1))))
    return shares


def spilling_parts(model, bus, records, carriers, spill, leak):
    """Decision clock and admission of every part whose whole spill overflows a quiet neighbour's room.

    A quiet neighbour keeps the room Z >> h, so such a part goes in only as a fraction. Only parts whose
    eighth spills no more than that room are listed.
    """
    shift = hold_shift(leak)
    by_clock = {record.clock: record for record in records}
    admitted = {(clock, carrier) for clock, carrier, _, _ in model.admissions}
    parts = []
    for clock, _, record_clock in model.grants:
        record = by_clock[record_clock]
        u = record_clock - PEAK_LATENCY
        rooms = [int(model.state["allowance"][clock][carrier]) >> shift for carrier in range(NUM_CARRIERS)]
        for carrier in range(NUM_CARRIERS):
            group = int(bus.group[u][carrier])
            phase = int(bus.phase[u][carrier][record.slot])
            gamma = coefficient(record.alpha[group], carriers[carrier].cfr_weight, phase)
            if not carries_pulse(bus.enable[u][carrier], gamma):
                continue
            strength = gamma[0] ** 2 + gamma[1] ** 2
            spills = [(target, (strength * sum(spill[carrier][target])) >> 10) for target in range(NUM_CARRIERS)
                      if target != carrier and bus.enable[u][target]]
            if any(value > rooms[target] for target, value in spills) and all(
                    value >> 6 <= rooms[target] for target, value in spills):
                parts.append((clock, (clock, carrier) in admitted))
    return parts


def case_setup(case):
    """Stage inputs, carrier signals, pulse tables, carrier settings, spill table and stage settings of a case."""
    inputs, signals = make_inputs(case.plans, case.clocks, seed=907)
    tables = [hann_half(plan.bandwidth_hz) for plan in case.plans]
    carriers = [CarrierConfig(cfr_weight=WEIGHT, evm_budget=case.budget, pulse_energy=pulse_energy(table))
                for table in tables]
    spill = spill_table(case.plans, tables)
    settings = [stage_settings(share=SHARE, leak_shift=case.leak), stage_settings(leak_shift=case.leak)]
    return inputs, signals, tables, carriers, spill, settings


def run_models(log, case, inputs, records, settings, carriers, tables, spill):
    log.info("model, stage 0")
    model0 = run_stage(0, inputs, records[0], settings[0], carriers, static_table(tables),
                       np.zeros(case.clocks, bool), case.clocks, spill_table=spill)
    log.info("model, stage 1")
    model1 = run_stage(1, model0.out, records[1], settings[1], carriers, static_table(tables),
                       np.zeros(case.clocks, bool), case.clocks, spill_table=spill)
    return model0, model1


def check_case(log, case, inputs, signals, out, records, models, carriers, spill):
    """Failures of the gate's admissions, the rooms and the carriers' EVM in a case, from the model runs."""
    origin, windows = case.origin, case.windows
    checked = range(case.first_checked, windows)
    failures = []

    # Count the parts admitted whole or in part and the refusal strobes per window
    admitted_total = np.zeros(windows, np.int64)
    for stage, model in enumerate(models):
        admitted = window_counts([clock for clock, _, _, _ in model.admissions], origin, windows)
        refused = window_counts([int(clock) for clock, _ in np.argwhere(model.refusal)], origin, windows)
        admitted_total += admitted
        log.info("stage %d, per window: admitted %s, budget_refusal strobes %s", stage, admitted.tolist(),
                 refused.tolist())

    # Count the parts that a quiet neighbour must take as a fraction, which a locked gate never admits
    spilled = np.zeros((2, windows), np.int64)
    for stage, (model, bus) in enumerate(zip(models, (inputs, models[0].out))):
        parts = spilling_parts(model, bus, records[stage], carriers, spill, case.leak)
        spilled[0] += window_counts([clock for clock, taken in parts if taken], origin, windows)
        spilled[1] += window_counts([clock for clock, taken in parts if not taken], origin, windows)
    log.info("parts too large whole for a quiet neighbour, both stages, per window: admitted %s, refused %s",
             spilled[0].tolist(), spilled[1].tolist())
    for index in checked:
        first = origin + index * WINDOW
        if admitted_total[index] == 0:
            failures.append(f"the gate admitted no part in clocks {first} to {first + WINDOW - 1} "
                            f"({spilled[1][index]} parts too large for a quiet neighbour refused)")
        elif spilled[0][index] == 0:
            failures.append(f"the gate admitted none of {spilled[1][index]} parts too large for a quiet neighbour "
                            f"in clocks {first} to {first + WINDOW - 1} ({admitted_total[index]} parts in all)")
        if index and admitted_total[index] < case.keep_share * admitted_total[0]:
            failures.append(f"the gate admitted {admitted_total[index]} parts in clocks {first} to "
                            f"{first + WINDOW - 1}, under {100 * case.keep_share:.0f}% of the "
                            f"{admitted_total[0]} of the first window")

    # Check that no stage leaves a carrier without room for long
    for stage, model in enumerate(models):
        shares = no_room_shares(model, origin, windows)
        log.info("stage %d, share of clocks with some carrier out of room, per window: %s", stage,
                 ", ".join(f"{100 * share:.1f}%" for share in shares))
        for index in checked:
            if shares[index] >= case.no_room_limit:
                first = origin + index * WINDOW
                failures.append(f"stage {stage} left some carrier without room in {100 * shares[index]:.1f}% of "
                                f"clocks {first} to {first + WINDOW - 1}, limit {100 * case.no_room_limit:.0f}%")

    # Check every carrier's EVM from all cancellation in its band
    last = origin + windows * WINDOW
    for index, (plan, carrier) in enumerate(zip(case.plans, carriers)):
        value = band_evm(inputs, out, signals[index], plan, origin, last)
        own = evm((out.ci + 1j * out.cq)[2 * LATENCY:case.clocks, index, :], signals[index], origin, last)
        limit = carrier.evm_budget / 65536 + EVM_MARGIN
        log.info("carrier %d: EVM in its band %.3f%%, own cancellation %.3f%%, limit %.3f%%", index, 100 * value,
                 100 * own, 100 * limit)
        if value > limit:
            failures.append(f"carrier {index} at {100 * value:.3f}% in its band, over {100 * limit:.3f}%")
    return failures


async def adjacent_case(dut, start=0, windows=WINDOWS, leak=LEAK, case=None):
    log = dut._log
    started = time.process_time()
    case = case or AdjacentCase(start=start, windows=windows, leak=leak)
    start, windows, leak, clocks = case.start, case.windows, case.leak, case.clocks
    inputs, signals, tables, carriers, spill, settings = case_setup(case)
    rms = float(np.sqrt(np.mean(inputs.xi.astype(float) ** 2 + inputs.xq.astype(float) ** 2)))
    log.info("composite rms %.0f, thresholds %d (%.1f dB), pulse energy %#06x, budget %#06x, spill table %s", rms,
             case.threshold, 20 * np.log10(case.threshold / rms), carriers[0].pulse_energy, case.budget, spill)

    # Write the thresholds from reset or after some traffic
    words = cfg_words(settings, thresholds=(case.threshold, case.threshold), pulse_len=PULSE_LEN)
    writes = {}
    if start:
        writes[start] = tuple(words)
        words = cfg_words(settings, thresholds=(THRESHOLD_OFF, THRESHOLD_OFF), pulse_len=PULSE_LEN)
    log.info("leak shift %d, thresholds written in clock %d, %d windows of %d clocks from clock %d, %d clocks in all",
             leak, start, windows, WINDOW, case.origin, clocks)

    # Run the RTL with the real peak detectors, then the model on their records
    bench = Bench(dut, injected=False)
    await bench.start(words, carriers, tables, spill_table=spill)
    middle, out, drops, refusals = await bench.run(inputs, [{}, {}], clocks, log=log, cfg_writes=writes,
                                                     every=20_000)
    records = bench.records
    log.info("detector records: stage 0 %d, stage 1 %d", len(records[0]), len(records[1]))
    model0, model1 = run_models(log, case, inputs, records, settings, carriers, tables, spill)
    failures = check_case(log, case, inputs, signals, out, records, (model0, model1), carriers, spill)

    # Compare both stages with the model
    try:
        compare(log, "stage 0 output", model0.out, middle, 0, clocks)
        compare(log, "stage 1 output", model1.out, out, 0, clocks)
        compare_events(log, "stage 0 peak_drop", model0.drop, drops[0], 0, clocks)
        compare_events(log, "stage 1 peak_drop", model1.drop, drops[1], 0, clocks)
        compare_events(log, "stage 0 budget_refusal", model0.refusal, refusals[0], 0, clocks)
        compare_events(log, "stage 1 budget_refusal", model1.refusal, refusals[1], 0, clocks)
    except AssertionError as error:
        failures.append(str(error))
    log.info("processor time of the cocotb process %.0f s", time.process_time() - started)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def adjacent_traffic(dut):
    """Adjacent carriers at the shipped settings from reset, and the gate keeps admitting parts."""
    await adjacent_case(dut, 0, WINDOWS)


@cocotb.test()
async def adjacent_traffic_leak11(dut):
    """The plan of adjacent_traffic at leak shift 11, one window once the slow meter has settled."""
    await adjacent_case(dut, case=settled(11))


@cocotb.test()
async def adjacent_traffic_leak13(dut):
    """The case of adjacent_traffic at leak shift 13 in both stages."""
    await adjacent_case(dut, 0, WINDOWS, leak=13)


# Runs outside CI with SDF_TESTCASE=adjacent_late_thresholds, because it takes 160,000 clocks
@cocotb.test()
async def adjacent_late_thresholds(dut):
    """The case of adjacent_traffic with the thresholds written after some traffic."""
    await adjacent_case(dut, LATE_START, LATE_WINDOWS)


@cocotb.test()
async def adjacent_traffic_leak8(dut):
    """The plan of adjacent_traffic at leak shift 8, one window once the slow meter has settled."""
    await adjacent_case(dut, case=settled(8))


@cocotb.test()
async def adjacent_traffic_leak10(dut):
    """The plan of adjacent_traffic at leak shift 10, one window once the slow meter has settled."""
    await adjacent_case(dut, case=settled(10))


@cocotb.test()
async def adjacent_weak_carrier(dut):
    """Carrier 3 at rms 20 beside carrier 2, whose room must keep coming back at leak shift 14."""
    await adjacent_case(dut, case=weak_case())


@cocotb.test()
async def adjacent_weak_carrier_budget1(dut):
    """Carrier 3 at rms 50 with every budget at 1%, at leak shift 14."""
    await adjacent_case(dut, case=weak_case(FAINT_RMS, FAINT_BUDGET))


def run_case(testcase):
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_adjacent", HERE, filelists=(), extra_sources=stage_sources(detector=True),
        build_name="cfr-detector", testcase=testcase)


def test_cfr_adjacent_traffic():
    run_case("adjacent_traffic")


def test_cfr_adjacent_traffic_leak11():
    run_case("adjacent_traffic_leak11")


def test_cfr_adjacent_traffic_leak13():
    run_case("adjacent_traffic_leak13")


def test_cfr_adjacent_traffic_leak8():
    run_case("adjacent_traffic_leak8")


def test_cfr_adjacent_traffic_leak10():
    run_case("adjacent_traffic_leak10")


def test_cfr_adjacent_weak_carrier():
    run_case("adjacent_weak_carrier")


def test_cfr_adjacent_weak_carrier_budget1():
    run_case("adjacent_weak_carrier_budget1")

