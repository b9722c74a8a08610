"""Steady traffic on two pairs of adjacent carriers through both stages"""

import time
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


async def adjacent_case(dut, start, windows, leak=LEAK):
    log = dut._log
    started = time.process_time()
    clocks = start + windows * WINDOW + 2 * LATENCY + 100
    inputs, signals = make_inputs(PLANS, clocks, seed=907)
    tables = [hann_half(plan.bandwidth_hz) for plan in PLANS]
    carriers = [CarrierConfig(cfr_weight=WEIGHT, evm_budget=BUDGET, pulse_energy=pulse_energy(table))
                for table in tables]
    spill = spill_table(PLANS, tables)
    settings = [stage_settings(share=SHARE, leak_shift=leak), stage_settings(leak_shift=leak)]
    rms = float(np.sqrt(np.mean(inputs.xi.astype(float) ** 2 + inputs.xq.astype(float) ** 2)))
    log.info("composite rms %.0f, thresholds %d (%.1f dB), pulse energy %#06x, spill table %s", rms, THRESHOLD,
             20 * np.log10(THRESHOLD / rms), carriers[0].pulse_energy, spill)

    # Write the thresholds from reset or after some traffic
    words = cfg_words(settings, thresholds=(THRESHOLD, THRESHOLD), pulse_len=PULSE_LEN)
    writes = {}
    if start:
        writes[start] = tuple(words)
        words = cfg_words(settings, thresholds=(THRESHOLD_OFF, THRESHOLD_OFF), pulse_len=PULSE_LEN)
    log.info("leak shift %d, thresholds written in clock %d, %d windows of %d clocks, %d clocks in all", leak, start,
             windows, WINDOW, clocks)

    # Run the RTL with the real peak detectors, then the model on their records
    bench = Bench(dut, injected=False)
    await bench.start(words, carriers, tables, spill_table=spill)
    middle, out, drops, refusals = await bench.run(inputs, [{}, {}], clocks, log=log, cfg_writes=writes,
                                                     every=20_000)
    records = bench.records
    log.info("detector records: stage 0 %d, stage 1 %d", len(records[0]), len(records[1]))
    log.info("model, stage 0")
    model0 = run_stage(0, inputs, records[0], settings[0], carriers, static_table(tables),
                       np.zeros(clocks, bool), clocks, spill_table=spill)
    log.info("model, stage 1")
    model1 = run_stage(1, model0.out, records[1], settings[1], carriers, static_table(tables),
                       np.zeros(clocks, bool), clocks, spill_table=spill)
    failures = []

    # Count the parts admitted whole or in part and the refusal strobes per window
    admitted_total = np.zeros(windows, np.int64)
    for stage, model in enumerate((model0, model1)):
        admitted = window_counts([clock for clock, _, _, _ in model.admissions], start, windows)
        refused = window_counts([int(clock) for clock, _ in np.argwhere(refusals[stage])], start, windows)
        admitted_total += admitted
        log.info("stage %d, per window: admitted %s, budget_refusal strobes %s", stage, admitted.tolist(),
                 refused.tolist())

    # Count the parts that a quiet neighbour must take as a fraction, which a locked gate never admits
    spilled = np.zeros((2, windows), np.int64)
    for stage, (model, bus) in enumerate(((model0, inputs), (model1, model0.out))):
        parts = spilling_parts(model, bus, records[stage], carriers, spill, leak)
        spilled[0] += window_counts([clock for clock, taken in parts if taken], start, windows)
        spilled[1] += window_counts([clock for clock, taken in parts if not taken], start, windows)
    log.info("parts too large whole for a quiet neighbour, both stages, per window: admitted %s, refused %s",
             spilled[0].tolist(), spilled[1].tolist())
    for index in range(1, windows):
        first = start + index * WINDOW
        if admitted_total[index] == 0:
            failures.append(f"the gate admitted no part in clocks {first} to {first + WINDOW - 1} "
                            f"({spilled[1][index]} parts too large for a quiet neighbour refused)")
        elif spilled[0][index] == 0:
            failures.append(f"the gate admitted none of {spilled[1][index]} parts too large for a quiet neighbour "
                            f"in clocks {first} to {first + WINDOW - 1} ({admitted_total[index]} parts in all)")

    # Check that no stage leaves a carrier without room for long, from the model run compared below
    for stage, model in enumerate((model0, model1)):
        shares = no_room_shares(model, start, windows)
        log.info("stage %d, share of clocks with some carrier out of room, per window: %s", stage,
                 ", ".join(f"{100 * share:.1f}%" for share in shares))
        for index in range(1, windows):
            if shares[index] >= NO_ROOM_LIMIT:
                first = start + index * WINDOW
                failures.append(f"stage {stage} left some carrier without room in {100 * shares[index]:.1f}% of "
                                f"clocks {first} to {first + WINDOW - 1}, limit {100 * NO_ROOM_LIMIT:.0f}%")

    # Check every carrier's EVM from all cancellation in its band
    last = start + windows * WINDOW
    for index, (plan, carrier) in enumerate(zip(PLANS, carriers)):
        value = band_evm(inputs, out, signals[index], plan, start, last)
        own = evm((out.ci + 1j * out.cq)[2 * LATENCY:clocks, index, :], signals[index], start, last)
        limit = carrier.evm_budget / 65536 + EVM_MARGIN
        log.info("carrier %d: EVM in its band %.3f%%, own cancellation %.3f%%, limit %.3f%%", index, 100 * value,
                 100 * own, 100 * limit)
        if value > limit:
            failures.append(f"carrier {index} at {100 * value:.3f}% in its band, over {100 * limit:.3f}%")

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
    """The case of adjacent_traffic at leak shift 11 in both stages."""
    await adjacent_case(dut, 0, WINDOWS, leak=11)


@cocotb.test()
async def adjacent_traffic_leak13(dut):
    """The case of adjacent_traffic at leak shift 13 in both stages."""
    await adjacent_case(dut, 0, WINDOWS, leak=13)


# Runs outside CI with SDF_TESTCASE=adjacent_late_thresholds, because it takes 160,000 clocks
@cocotb.test()
async def adjacent_late_thresholds(dut):
    """The case of adjacent_traffic with the thresholds written after some traffic."""
    await adjacent_case(dut, LATE_START, LATE_WINDOWS)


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
