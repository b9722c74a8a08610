"""Spill between adjacent carriers and the saved room of the budget gate"""

from pathlib import Path

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, PeakRecord, coefficient, run_stage
from model.cfr_peak import PEAK_LATENCY
from harness import Bench, stage_sources
from signals import SAMPLE_RATE, CarrierPlan, carrier_settings, find_peaks, make_inputs
from test_cfr import EVM_MARGIN, band_tables, cfg_words, run_both, stage_settings

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY
GRANT_DELAY = 12

# Carriers 1 and 2 sit about 2 MHz apart at their edges, in different groups
ADJACENT = [
    CarrierPlan(offset_hz=-150e6, bandwidth_hz=40e6, rms=1500, group=0),
    CarrierPlan(offset_hz=-20e6, bandwidth_hz=20e6, rms=1500, group=0),
    CarrierPlan(offset_hz=12e6, bandwidth_hz=40e6, rms=1500, group=1),
    CarrierPlan(offset_hz=150e6, bandwidth_hz=20e6, rms=1500, group=1),
]
GROUP_BUDGETS = (0x0CCD, 0x028F)
SPILL_POINTS = 4096
SPILL_CLOCKS = 9000
SPILL_WARMUP = 1500
SPILL_SWITCH = 4500
NEIGHBOUR = 2


def pulse_response(table, frequency):
    """G(f) of a symmetric pulse table at frequencies in Hz."""
    offsets = np.arange(-31, 32)
    shape = np.asarray(table, float)[np.abs(offsets)] / 16384
    return np.cos(2 * np.pi * np.outer(frequency, offsets) / SAMPLE_RATE) @ shape


def wrap(frequency):
    return (frequency + SAMPLE_RATE / 2) % SAMPLE_RATE - SAMPLE_RATE / 2


def spill_table(plans, tables):
    """(eta, xi) of every pair, in Q6.10 rounded up, from the formulas of the specification."""
    grid = SAMPLE_RATE * np.arange(SPILL_POINTS) / SPILL_POINTS
    table = [[(0, 0)] * len(plans) for _ in plans]
    for target, other in enumerate(plans):
        inside = grid[np.abs(wrap(grid - other.offset_hz)) <= other.bandwidth_hz / 2]
        own = np.abs(pulse_response(tables[target], wrap(inside - other.offset_hz)))
        for source, plan in enumerate(plans):
            if source == target:
                continue
            spill = pulse_response(tables[source], wrap(inside - plan.offset_hz))
            eta = int(np.ceil(1024 * np.sum(spill ** 2) / SPILL_POINTS))
            xi = int(np.ceil(1024 * np.sum(np.abs(spill) * own) / SPILL_POINTS))
            table[source][target] = (eta, xi)
    return table


def band_evm(inputs, out, carriers, plan, first, last):
    """EVM of a carrier from all cancellation in its band, over input clocks [first, last)."""
    delay = 2 * LATENCY
    before = (inputs.xi[first:last] + 1j * inputs.xq[first:last]).reshape(-1)
    after = (out.xi[first + delay:last + delay] + 1j * out.xq[first + delay:last + delay]).reshape(-1)
    removed = np.fft.fft(before - after)
    frequency = np.fft.fftfreq(len(removed), 1 / SAMPLE_RATE)
    inside = np.abs(frequency - plan.offset_hz) <= plan.bandwidth_hz / 2
    noise = np.sum(np.abs(removed[inside]) ** 2) / len(removed)
    power = np.sum(np.abs(carriers[first:last]) ** 2)
    return float(np.sqrt(noise / power))


def group_peaks(peaks, group, first, last):
    """Peaks in record clocks [first, last) with only one group's excess, owned by that group."""
    kept = {}
    for clock, record in peaks.items():
        if first <= clock < last:
            alpha = [(0, 0), (0, 0)]
            alpha[group] = record.alpha[group]
            if alpha[group] != (0, 0):
                kept[clock] = PeakRecord(clock=clock, slot=record.slot, owner=group, alpha=tuple(alpha))
    return kept


def stale_table(table, carrier):
    """The table that the gate uses while a carrier's entries are marked stale."""
    full = [[entry for entry in row] for row in table]
    for other in range(len(table)):
        if other != carrier:
            full[carrier][other] = (0xFFFF, 0xFFFF)
            full[other][carrier] = (0xFFFF, 0xFFFF)
    return full


@cocotb.test()
async def spill_neighbour(dut):
    """Group 0's pulses spill into a group 1 carrier at a 1% budget, whose own peaks filled its bucket first."""
    await neighbour_case(dut, stale=False)


@cocotb.test()
async def spill_stale(dut):
    """The case of spill_neighbour with carrier 2's entries marked stale, charged at full scale."""
    await neighbour_case(dut, stale=True)


async def neighbour_case(dut, stale):
    log = dut._log
    clocks = SPILL_CLOCKS + 2 * LATENCY + 100
    inputs, signals = make_inputs(ADJACENT, clocks, seed=307)
    tables = band_tables(ADJACENT)
    carriers = carrier_settings(ADJACENT, tables)
    for carrier, plan in zip(carriers, ADJACENT):
        carrier.evm_budget = GROUP_BUDGETS[plan.group]
    spill = spill_table(ADJACENT, tables)
    log.info("spill table %s", spill)
    assert spill[1][NEIGHBOUR][0] > 0, "the adjacent carrier gets no spill entry"
    settings = [stage_settings(leak_shift=10), stage_settings(leak_shift=10)]
    table_at = lambda clock: tables

    # Let group 1 fill carrier 2's bucket, then let group 0 peak against it
    rms = np.sqrt(np.mean(inputs.xi.astype(float) ** 2 + inputs.xq.astype(float) ** 2))
    found = find_peaks(inputs, 1.5 * rms, 4)
    peaks0 = group_peaks(found, 1, SPILL_WARMUP, SPILL_SWITCH)
    peaks0.update({clock: record for clock, record in found.items() if SPILL_SWITCH <= clock < SPILL_CLOCKS})
    peaks1 = {clock + LATENCY: PeakRecord(clock=clock + LATENCY, slot=record.slot, owner=record.owner,
                                          alpha=record.alpha)
              for clock, record in peaks0.items()}
    peaks = [peaks0, peaks1]
    log.info("%d peaks per stage, group 1 first", len(peaks0))

    # Run against the model, which takes a marked carrier's row and column at full scale
    bench = Bench(dut)
    await bench.start(cfg_words(settings), carriers, tables, spill_table=spill,
                      spill_stale=(1 << NEIGHBOUR) if stale else 0)
    charged = stale_table(spill, NEIGHBOUR) if stale else spill
    _, _, _, out, _, refusals = await run_both(bench, log, inputs, peaks, settings, carriers, table_at, clocks,
                                               spill_table=charged)

    # Check every carrier's band against its budget
    failures = []
    for index, (plan, carrier) in enumerate(zip(ADJACENT, carriers)):
        first = SPILL_SWITCH - PEAK_LATENCY
        value = band_evm(inputs, out, signals[index], plan, first, SPILL_CLOCKS - PEAK_LATENCY)
        limit = carrier.evm_budget / 65536 + EVM_MARGIN
        log.info("carrier %d, group %d: EVM in its band %.3f%%, limit %.3f%%", index, plan.group,
                 100 * value, 100 * limit)
        if value > limit:
            failures.append(f"carrier {index} at {100 * value:.3f}% over {100 * limit:.3f}%")

    # Check that the neighbour's room refused carrier 1 parts beyond what their own budget refuses, and
    # that the stale mark refused more than the table
    baseline = spill if stale else None
    reference = run_stage(0, inputs, list(peaks0.values()), settings[0], carriers, table_at,
                          np.zeros(clocks, bool), clocks, **({"spill_table": baseline} if baseline else {}))
    spilled = int(np.sum(refusals[0][:, 1]))
    fewer = int(np.sum(reference.refusal[:, 1]))
    log.info("carrier 1 parts refused in stage 0: %d %s, %d %s", spilled, "marked stale" if stale else "with the table",
             fewer, "with the table" if stale else "without a table")
    if spilled <= fewer:
        failures.append("the neighbour's room refused no more carrier 1 parts than the reference run")
    assert not failures, "; ".join(failures)


# Saved room at leak shift 12, from a run of dense parts, after a short pause and after a quiet spell
ROOM_LEAK = 12
ROOM_CARRIER = 0
ACTIVE_FIRST = 12_000
ACTIVE_LAST = 14_000
ACTIVE_SPACING = 8
PAUSE = 500
QUIET = 2 ** (ROOM_LEAK + 1) + 200
BIG_PART_CLOCKS = 380


def predicted(alpha, carrier_cfg, phase):
    gamma = coefficient(alpha, carrier_cfg.cfr_weight, phase)
    return ((gamma[0] ** 2 + gamma[1] ** 2) * carrier_cfg.pulse_energy) >> 10


def sized_alpha(carrier_cfg, phase, energy):
    """Group 0 excess whose part of the carrier predicts about the energy."""
    unit = predicted((1000, 0), carrier_cfg, phase)
    return (int(round(1000 * np.sqrt(energy / unit))), 0)


@cocotb.test()
async def saved_room(dut):
    """A carrier at steady cancellation keeps room after a short pause, and a quiet one does not."""
    log = dut._log
    big_first = ACTIVE_LAST + PAUSE
    big_second = big_first + QUIET
    clocks = big_second + 2 * LATENCY + 200
    inputs, _ = make_inputs(ADJACENT, clocks, seed=401)
    inputs.energy[:] = np.mean(inputs.energy, axis=0).astype(np.int64)
    tables = band_tables(ADJACENT)
    carriers = carrier_settings(ADJACENT, tables)

    # Silence carrier 1, the other carrier of group 0
    # Every part of a peak goes in at the largest own shift, and carrier 1 would receive a part of each
    # excess and set that shift from its own room.
    carriers[1].cfr_weight = 0
    settings = [stage_settings(share=0xFFFF, leak_shift=ROOM_LEAK), stage_settings(leak_shift=ROOM_LEAK)]
    table_at = lambda clock: tables

    # Size the parts from the allowance of a run without peaks
    idle = run_stage(0, inputs, [], settings[0], carriers, table_at, np.zeros(clocks, bool), clocks)
    allowance = int(idle.state["allowance"][ACTIVE_FIRST][ROOM_CARRIER])
    per_clock = allowance / 2 ** ROOM_LEAK
    log.info("allowance %d, %.1f per clock of budget", allowance, per_clock)

    # Place dense parts at twice the budget rate, then one large part after the pause and after the quiet spell
    peaks0 = {}
    for u in range(ACTIVE_FIRST, ACTIVE_LAST, ACTIVE_SPACING):
        phase = int(inputs.phase[u][ROOM_CARRIER][0])
        alpha = sized_alpha(carriers[ROOM_CARRIER], phase, 2 * ACTIVE_SPACING * per_clock)
        peaks0[u + PEAK_LATENCY] = PeakRecord(clock=u + PEAK_LATENCY, slot=0, owner=0, alpha=(alpha, (0, 0)))
    for u in (big_first, big_second):
        phase = int(inputs.phase[u][ROOM_CARRIER][0])
        alpha = sized_alpha(carriers[ROOM_CARRIER], phase, BIG_PART_CLOCKS * per_clock)
        peaks0[u + PEAK_LATENCY] = PeakRecord(clock=u + PEAK_LATENCY, slot=0, owner=0, alpha=(alpha, (0, 0)))
    log.info("%d dense parts, large parts at input clocks %d and %d", len(peaks0) - 2, big_first, big_second)

    # Run against the model
    bench = Bench(dut)
    await bench.start(cfg_words(settings), carriers, tables)
    model0, _, _, _, _, refusals = await run_both(bench, log, inputs, [peaks0, {}], settings, carriers,
                                                 table_at, clocks)

    # Check the two large parts
    after_pause = bool(refusals[0][big_first + PEAK_LATENCY + GRANT_DELAY + 1][ROOM_CARRIER])
    after_quiet = bool(refusals[0][big_second + PEAK_LATENCY + GRANT_DELAY + 1][ROOM_CARRIER])
    admitted = [clock for clock, carrier, _, _ in model0.admissions if carrier == ROOM_CARRIER]
    log.info("large part after the pause %s, after the quiet spell %s", "refused" if after_pause else "whole",
             "refused" if after_quiet else "whole")
    assert not after_pause, "the part after a short pause did not go in whole"
    assert after_quiet, "the part after the quiet spell went in whole"
    assert big_second + PEAK_LATENCY + GRANT_DELAY in admitted, "the part after the quiet spell got nothing"


def test_cfr_spill_neighbour():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_spill", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="spill_neighbour")


def test_cfr_spill_stale():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_spill", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="spill_stale")


def test_cfr_saved_room():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_spill", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="saved_room")
