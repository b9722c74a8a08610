"""Budget gate tests after a power drop and for a refused group"""

from pathlib import Path
from types import SimpleNamespace

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, PeakRecord, StageBus
from model.cfr_peak import PEAK_LATENCY
from model.combiner import clock_energy
from model.config import NUM_CARRIERS, PULSE_HALF
from harness import Bench, stage_sources
from signals import (SAMPLE_RATE, CarrierPlan, carrier_settings, evm, find_peaks, make_inputs,
                     noise_band, pulse_half)
from test_cfr import PLANS, band_tables, cfg_words, stage_settings

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY
EVM_MARGIN = 0.003

# Power drop case
# The window of eleven time constants is a 0.5 ms slot at leak shift 14, scaled down to leak shift 10 to
# keep the run short.
DROP_CARRIER = 1
DROP_DB = -10.0
DROP_LEAK = 10
DROP_SETTLE = 6 << DROP_LEAK
DROP_WINDOW = 11 << DROP_LEAK
DROP_LEVEL = 1.5

# Refused group case
SPLIT_LEAK = 12
SPLIT_NOISE = 300
SPLIT_PEAK = 1500
SPLIT_THRESHOLD = 3600
SPLIT_FIRST = 1200

# Warm group 1 up with the same peaks, so that its spend meter keeps it the full saved room
WARMUP_FIRST = 200
WARMUP_SPACING = 60
WARMUP_PEAKS = 15
SPLIT_SPACING = 150
SPLIT_PEAKS = 12
SPLIT_TOLERANCE = 0.05
SPLIT_SLACK = 8
SMALL_BUDGET = 0x0020
LARGE_BUDGET = 0xFFFF


def carrier_cancel(bus, carrier, clocks, stages=1):
    """Baseband cancellation of a carrier after some stages, by input clock."""
    return (bus.ci + 1j * bus.cq)[stages * LATENCY:clocks, carrier, :]


def drop_case(stages=1, share=0xFFFF):
    """Stimulus of the power drop case: no peaks before the drop, dense peaks after it."""
    drop = DROP_SETTLE
    clocks = drop + DROP_WINDOW + stages * LATENCY + 40
    usable = clocks - stages * LATENCY
    inputs, signals = make_inputs(PLANS, clocks, seed=61, gain_steps={DROP_CARRIER: (drop, DROP_DB)})
    tables = band_tables(PLANS)
    carriers = carrier_settings(PLANS, tables)
    settings = [stage_settings(share=share, leak_shift=DROP_LEAK), stage_settings(leak_shift=DROP_LEAK)]

    # Find peaks after the drop only, so no carrier is charged before it
    after = (inputs.xi + 1j * inputs.xq)[drop:]
    rms = float(np.sqrt(np.mean(np.abs(after) ** 2)))
    peaks = find_peaks(inputs, threshold=DROP_LEVEL * rms, spacing=4, first=drop, last=usable - 40)

    # Give stage 1 the same peaks, so that both stages cancel each of them
    second = {}
    if stages > 1:
        second = {clock + LATENCY: PeakRecord(clock=clock + LATENCY, slot=peak.slot, owner=peak.owner,
                                              alpha=peak.alpha)
                  for clock, peak in peaks.items() if clock + LATENCY < clocks - LATENCY - 40}
    return SimpleNamespace(drop=drop, clocks=clocks, usable=usable, inputs=inputs, signals=signals,
                           tables=tables, carriers=carriers, settings=settings, peaks=peaks, second=second,
                           rms=rms, stages=stages)


def check_drop(log, case, middle, refusals):
    """Every carrier's EVM after the drop, against its new power, within its budget plus 0.3 points."""
    drop, clocks, usable = case.drop, case.clocks, case.usable
    budget_exceeded = []
    for carrier in range(NUM_CARRIERS):
        cancel = carrier_cancel(middle, carrier, clocks, case.stages)
        budget = case.carriers[carrier].evm_budget / 65536
        before = evm(cancel, case.signals[carrier][:usable], 200, drop - PULSE_HALF)
        value = evm(cancel, case.signals[carrier][:usable], drop, drop + DROP_WINDOW)
        log.info("carrier %d: EVM %.2f%% before the drop, %.2f%% over the window after it "
                 "(budget %.2f%%, %d refusals)", carrier, 100 * before, 100 * value, 100 * budget,
                 int(refusals[:, carrier].sum()))
        assert before == 0.0, f"carrier {carrier} received cancellation before the drop"
        if value > budget + EVM_MARGIN:
            budget_exceeded.append((carrier, value))

    # Report the shape of the burst on the dropped carrier
    cancel = carrier_cancel(middle, DROP_CARRIER, clocks, case.stages)
    span = 2 << DROP_LEAK
    for first in range(drop, drop + DROP_WINDOW, span):
        value = evm(cancel, case.signals[DROP_CARRIER][:usable], first, first + span)
        log.info("carrier %d, clocks %d to %d: EVM %.2f%%", DROP_CARRIER, first, first + span - 1, 100 * value)

    assert refusals[drop:, DROP_CARRIER].sum() > 0, "the gate never refused the dropped carrier"
    assert not budget_exceeded, (
        "EVM over the budget plus 0.3 points after the drop: "
        + ", ".join(f"carrier {carrier} {100 * value:.2f}%" for carrier, value in budget_exceeded))


@cocotb.test()
async def credit_after_drop(dut):
    """A carrier quiet at full power drops 10 dB, then peaks arrive and it must stay in its budget."""
    log = dut._log
    case = drop_case()
    log.info("drop of %.0f dB on carrier %d in clock %d, leak shift %d, window %d clocks, "
             "%d peaks at %.1f times the rms %.0f", DROP_DB, DROP_CARRIER, case.drop, DROP_LEAK,
             DROP_WINDOW, len(case.peaks), DROP_LEVEL, case.rms)
    bench = Bench(dut)
    await bench.start(cfg_words(case.settings), case.carriers, case.tables)
    middle, _, drops, refusals = await bench.run(case.inputs, [case.peaks, {}], case.clocks, log=log)
    log.info("%d peaks dropped for want of a generator", int(drops[0].sum()))
    check_drop(log, case, middle, refusals[0])


@cocotb.test()
async def credit_after_drop_two_stages(dut):
    """The power drop case with stage 0 at half the budget and stage 1 cancelling the same peaks."""
    log = dut._log
    case = drop_case(stages=2, share=0x8000)
    log.info("drop of %.0f dB on carrier %d in clock %d, leak shift %d, window %d clocks, %d peaks in each "
             "stage, stage 0 share one half", DROP_DB, DROP_CARRIER, case.drop, DROP_LEAK, DROP_WINDOW,
             len(case.peaks))
    bench = Bench(dut)
    await bench.start(cfg_words(case.settings), case.carriers, case.tables)
    _, out, drops, refusals = await bench.run(case.inputs, [case.peaks, case.second], case.clocks, log=log)
    log.info("peaks dropped for want of a generator: %s per stage", drops.sum(axis=(1, 2)).tolist())
    check_drop(log, case, out, refusals[0] + refusals[1])


def coherent_inputs(plans, clocks, seed, peak_samples, peak_amplitude):
    """Quiet carriers with a pulse of every carrier placed in phase on each peak sample.

    Each carrier's pulse has the shape of its own cancellation pulse, so a stage that cancels a
    carrier's part leaves none of that carrier's pulse at the peak.
    Returns the stage input and the carrier signals (clocks x 2 complex).
    """
    rng = np.random.default_rng(seed)
    samples = 2 * clocks
    inputs = StageBus.zeros(clocks)
    signals = []
    total = np.zeros(samples, complex)
    total0 = np.zeros(samples, complex)
    n = np.arange(samples)
    for index, plan in enumerate(plans):
        frequency = int(round(plan.offset_hz / SAMPLE_RATE * 2 ** 32)) & 0xFFFFFFFF
        accumulator = (int(rng.integers(0, 2 ** 32)) + n * frequency) & 0xFFFFFFFF
        rotation = np.exp(2j * np.pi * accumulator / 2 ** 32)
        base = noise_band(rng, samples, plan.bandwidth_hz) * plan.rms

        # Place the pulses so that every carrier peaks at phase zero on the sample
        half = pulse_half(plan.bandwidth_hz) / 16384
        shape = np.concatenate([half[:0:-1], half])
        for sample in peak_samples:
            start = sample - (len(half) - 1)
            base[start:start + len(shape)] += peak_amplitude * shape * np.conj(rotation[sample])

        signal = base * rotation
        signal = np.round(signal.real) + 1j * np.round(signal.imag)
        signals.append(signal.reshape(clocks, 2))
        total += signal
        if plan.group == 0:
            total0 += signal
        inputs.phase[:, index, :] = (accumulator >> 16).reshape(clocks, 2)
        inputs.energy[:, index] = clock_energy(signal.real.astype(np.int64), signal.imag.astype(np.int64))
        inputs.enable[:, index] = 1
        inputs.group[:, index] = plan.group
    clip = lambda values: np.clip(values, -32768, 32767).astype(np.int64).reshape(clocks, 2)
    inputs.xi, inputs.xq = clip(total.real), clip(total.imag)
    inputs.x0i, inputs.x0q = clip(total0.real), clip(total0.imag)
    return inputs, signals


def group_removal(bus, stages, group_members, phases, sample):
    """Cancellation of a group's carriers after some stages at one input sample, at the carriers' frequencies."""
    clock, slot = divmod(sample, 2)
    out_clock = clock + stages * LATENCY
    total = 0j
    for carrier in group_members:
        value = complex(bus.ci[out_clock][carrier][slot], bus.cq[out_clock][carrier][slot])
        total += value * np.exp(2j * np.pi * phases[clock][carrier][slot] / 2 ** 16)
    return total


def split_case():
    """Stimulus of the refused group case: isolated coherent peaks, group 0 at a small budget."""
    plans = [CarrierPlan(plan.offset_hz, plan.bandwidth_hz, SPLIT_NOISE, plan.group) for plan in PLANS]
    peak_samples = [2 * (SPLIT_FIRST + SPLIT_SPACING * index) + index % 2 for index in range(SPLIT_PEAKS)]
    warmup_samples = [2 * (WARMUP_FIRST + WARMUP_SPACING * index) + index % 2 for index in range(WARMUP_PEAKS)]
    clocks = SPLIT_FIRST + SPLIT_SPACING * SPLIT_PEAKS + 2 * LATENCY + 100
    inputs, _ = coherent_inputs(plans, clocks, 71, warmup_samples + peak_samples, SPLIT_PEAK)
    tables = band_tables(plans)
    carriers = carrier_settings(plans, tables)
    for carrier, plan in zip(carriers, plans):
        carrier.evm_budget = SMALL_BUDGET if plan.group == 0 else LARGE_BUDGET
    settings = [stage_settings(share=0xFFFF, leak_shift=SPLIT_LEAK), stage_settings(leak_shift=SPLIT_LEAK)]
    return SimpleNamespace(plans=plans, peak_samples=peak_samples, warmup_samples=warmup_samples,
                           clocks=clocks, inputs=inputs,
                           tables=tables, carriers=carriers, settings=settings,
                           thresholds=(SPLIT_THRESHOLD, SPLIT_THRESHOLD))


def check_split(log, case, middle, out, records, drop_count, refusals):
    """Group 0 refused in stage 0, and group 1's removal at every peak within its own share."""
    found = sorted(record.sample() for record in records)
    assert found == case.warmup_samples + case.peak_samples, (
        f"stage 0 records at samples {found}, peaks at {case.warmup_samples + case.peak_samples}")
    assert drop_count == 0, "a peak found no generator"
    group0 = [index for index, plan in enumerate(case.plans) if plan.group == 0]
    group1 = [index for index, plan in enumerate(case.plans) if plan.group == 1]
    assert not np.any(middle.ci[:, group0]) and not np.any(middle.cq[:, group0]), (
        "group 0 received cancellation in stage 0 despite its small budget")
    # Count the refusals of the checked peaks only, after the warm-up
    first = SPLIT_FIRST + PEAK_LATENCY
    refusals = [strobes[first:] for strobes in refusals]
    assert refusals[0][:, group0].sum() == len(group0) * SPLIT_PEAKS, "group 0 was not refused on every peak"
    assert refusals[0][:, group1].sum() == 0 and refusals[1][:, group1].sum() == 0, "group 1 was refused"

    # Compare group 1's removal at every peak with its own share of the excess
    inputs = case.inputs
    x = (inputs.xi + 1j * inputs.xq).reshape(-1)
    x0 = (inputs.x0i + 1j * inputs.x0q).reshape(-1)
    failures = []
    totals = np.zeros(3)
    for sample in case.peak_samples:
        value = x[sample]
        direction = value / abs(value)
        share0 = float(np.clip((x0[sample] * np.conj(value)).real / abs(value) ** 2, 0, 1))
        own = (1 - share0) * (abs(value) - SPLIT_THRESHOLD)
        first = (group_removal(middle, 1, group1, inputs.phase, sample) * np.conj(direction)).real
        both = (group_removal(out, 2, group1, inputs.phase, sample) * np.conj(direction)).real
        totals += (own, first, both)
        log.info("peak at sample %d: |x| %.0f, group 0 share %.3f, group 1 own share %.0f, "
                 "removed by group 1 in stage 0 %.0f and in both stages %.0f", sample, abs(value),
                 share0, own, first, both)
        assert abs(first - own) <= SPLIT_TOLERANCE * own + SPLIT_SLACK, (
            f"peak at sample {sample}: group 1 removed {first:.0f} in stage 0, its share is {own:.0f}")
        # Allow for the interpolated peak, which stage 0 may have cancelled a little past the sample's share
        limit = (1 + SPLIT_TOLERANCE) * max(own, first) + SPLIT_SLACK
        if both > limit:
            failures.append((sample, limit, both))
    log.info("over all peaks group 1's own share is %.0f, it removed %.0f in stage 0 and %.0f in both "
             "stages (%.2f times its share)", *totals, totals[2] / totals[0])
    assert not failures, (
        f"group 1 removed more than its share on {len(failures)} of {SPLIT_PEAKS} peaks, first at "
        f"sample {failures[0][0]}: {failures[0][2]:.0f} against at most {failures[0][1]:.0f}")


@cocotb.test()
async def refused_group_split(dut):
    """Group 0 is refused in stage 0, and group 1 must not be charged its share in stage 1."""
    log = dut._log
    case = split_case()
    log.info("%d coherent peaks of %d per carrier on noise of rms %d per carrier, both thresholds %d, "
             "group 0 budget %#06x, group 1 budget %#06x", SPLIT_PEAKS, SPLIT_PEAK, SPLIT_NOISE,
             SPLIT_THRESHOLD, SMALL_BUDGET, LARGE_BUDGET)
    bench = Bench(dut, injected=False)
    await bench.start(cfg_words(case.settings, thresholds=case.thresholds, pulse_len=8), case.carriers,
                      case.tables)
    middle, out, drops, refusals = await bench.run(case.inputs, [{}, {}], case.clocks, log=log)
    log.info("detector records: stage 0 %d, stage 1 %d", len(bench.records[0]), len(bench.records[1]))
    check_split(log, case, middle, out, bench.records[0], int(drops.sum()), refusals)


def test_cfr_credit_after_drop():
    from common.sim import run
    sources = stage_sources()
    run("sdf_cfr_tb", "test_cfr_gate", HERE, filelists=(), extra_sources=sources, build_name="cfr-stage",
        testcase="credit_after_drop")


def test_cfr_credit_after_drop_two_stages():
    from common.sim import run
    sources = stage_sources()
    run("sdf_cfr_tb", "test_cfr_gate", HERE, filelists=(), extra_sources=sources, build_name="cfr-stage",
        testcase="credit_after_drop_two_stages")


def test_cfr_refused_group_split():
    from common.sim import run
    sources = stage_sources(detector=True)
    run("sdf_cfr_tb", "test_cfr_gate", HERE, filelists=(), extra_sources=sources,
        build_name="cfr-detector", testcase="refused_group_split")
