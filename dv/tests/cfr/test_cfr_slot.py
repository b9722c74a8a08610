"""Carrier EVM over a 0.5 ms slot after a power drop, both stages"""

from pathlib import Path

import cocotb
import numpy as np
import pytest

from model.cfr_cancel import STAGE_LATENCY, PeakRecord
from model.config import NUM_CARRIERS, PULSE_HALF
from harness import Bench, stage_sources
from signals import carrier_settings, evm, find_peaks, make_inputs
from test_cfr import PLANS, band_tables, cfg_words, stage_settings
from common.sim import CheckFailed

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY
EVM_MARGIN = 0.003
SLOT_CLOCKS = 184_320

# Carrier 1 drops by 10 dB and carrier 3 by 20 dB, after four time constants without peaks
DROPS = {1: -10.0, 3: -20.0}
SETTLE_CONSTANTS = 4
PEAK_LEVEL = 1.5
STAGE0_SHARE = 0x8000

# Budget near the largest that a 20 dB drop of a quiet carrier allows at leak shift 10 (13%)
WIDE_BUDGET = 0x2000

# An active carrier drops 13 dB after a pause of an eighth of a time constant
ACTIVE_DROPS = {1: -10.0, 3: -13.0}
ACTIVE_PAUSE_SHIFT = 3
ACTIVE_RATE = 0.5


async def slot_after_drop(dut, leak, budget=0x0666, active=False, steps=DROPS):
    log = dut._log
    drop = SETTLE_CONSTANTS << leak
    clocks = drop + SLOT_CLOCKS + 2 * LATENCY + 40
    usable = clocks - 2 * LATENCY
    inputs, signals = make_inputs(PLANS, clocks, seed=131 + leak,
                                  gain_steps={carrier: (drop, gain) for carrier, gain in steps.items()})
    tables = band_tables(PLANS)
    carriers = carrier_settings(PLANS, tables, budget=budget)
    settings = [stage_settings(share=STAGE0_SHARE, leak_shift=leak), stage_settings(leak_shift=leak)]

    # Find peaks after the drop only, so every carrier has saved all it can
    after = (inputs.xi + 1j * inputs.xq)[drop:]
    rms = float(np.sqrt(np.mean(np.abs(after) ** 2)))
    peaks = find_peaks(inputs, threshold=PEAK_LEVEL * rms, spacing=4, first=drop, last=usable - 40)

    # Keep an active carrier busy from one time constant on, up to a pause before the drop
    if active:
        before = (inputs.xi + 1j * inputs.xq)[:drop]
        level = PEAK_LEVEL * float(np.sqrt(np.mean(np.abs(before) ** 2)))
        pause = drop - (1 << (leak - ACTIVE_PAUSE_SHIFT))
        peaks.update(find_peaks(inputs, threshold=level, spacing=4, first=1 << leak, last=pause))

    # Give stage 1 the same peaks, so that both stages cancel each of them
    second = {clock + LATENCY: PeakRecord(clock=clock + LATENCY, slot=peak.slot, owner=peak.owner, alpha=peak.alpha)
              for clock, peak in peaks.items() if clock + LATENCY < clocks - LATENCY - 40}
    log.info("leak shift %d: drops %s in clock %d of %s carriers, %d peaks in stage 0 and %d in stage 1 over "
             "a slot of %d clocks, stage 0 share %#06x, budgets %#06x", leak, steps, drop,
             "active" if active else "quiet", len(peaks), len(second),
             SLOT_CLOCKS, STAGE0_SHARE, budget)

    bench = Bench(dut)
    await bench.start(cfg_words(settings), carriers, tables)
    _, out, peak_drops, refusals = await bench.run(inputs, [peaks, second], clocks, log=log, cancel_only=True)
    log.info("peaks dropped for want of a generator: %s per stage, refusals %s per stage",
             peak_drops.sum(axis=(1, 2)).tolist(), refusals.sum(axis=(1, 2)).tolist())

    # Measure each carrier's EVM over the slot that starts at the drop
    exceeded = []
    for carrier in range(NUM_CARRIERS):
        cancel = (out.ci + 1j * out.cq)[2 * LATENCY:clocks, carrier, :]
        budget = carriers[carrier].evm_budget / 65536
        before = evm(cancel, signals[carrier][:usable], 0, drop - PULSE_HALF)
        value = evm(cancel, signals[carrier][:usable], drop, drop + SLOT_CLOCKS)
        first = evm(cancel, signals[carrier][:usable], drop, drop + (1 << leak))
        log.info("carrier %d, step %+.0f dB: EVM %.2f%% over the slot, %.2f%% over the first %d clocks, %.2f%% "
                 "before the drop (budget %.2f%%, %d refusals)", carrier, steps.get(carrier, 0.0), 100 * value,
                 100 * first, 1 << leak, 100 * before, 100 * budget, int(refusals[:, drop:, carrier].sum()))
        if active:
            busy = evm(cancel, signals[carrier][:usable], 1 << leak, drop - (1 << (leak - ACTIVE_PAUSE_SHIFT)))
            assert busy ** 2 >= ACTIVE_RATE * budget ** 2, (
                f"carrier {carrier} received {100 * busy:.2f}% before the drop, less than half its budget rate")
        else:
            assert before == 0.0, f"carrier {carrier} received cancellation before the drop"
        if value > budget + EVM_MARGIN:
            exceeded.append((carrier, value))
    assert refusals[:, drop:, 3].sum() > 0, "the gate never refused the carrier with the largest drop"
    assert not exceeded, ("EVM over the budget plus 0.3 points over the slot: "
                          + ", ".join(f"carrier {carrier} {100 * value:.2f}%" for carrier, value in exceeded))


@cocotb.test()
async def slot_after_drop_leak10(dut):
    """Drops of 10 and 20 dB at leak shift 10, EVM of both stages over one slot."""
    await slot_after_drop(dut, 10)


@cocotb.test()
async def slot_after_drop_leak14(dut):
    """Drops of 10 and 20 dB at leak shift 14, EVM of both stages over one slot."""
    await slot_after_drop(dut, 14)


@cocotb.test()
async def slot_after_drop_wide_budget_leak10(dut):
    """Drops of 10 and 20 dB of quiet carriers at leak shift 10 with budgets of 12.5%."""
    await slot_after_drop(dut, 10, budget=WIDE_BUDGET)


@cocotb.test()
async def slot_after_drop_active_leak14(dut):
    """Drops of 10 and 13 dB at leak shift 14 of carriers that received cancellation until a short pause."""
    await slot_after_drop(dut, 14, active=True, steps=ACTIVE_DROPS)


def test_cfr_slot_after_drop_leak10():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_slot", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="slot_after_drop_leak10")


def test_cfr_slot_after_drop_leak14():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_slot", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="slot_after_drop_leak14")


def test_cfr_slot_after_drop_wide_budget_leak10():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_slot", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="slot_after_drop_wide_budget_leak10")


@pytest.mark.xfail(reason="known issue: an active carrier reaches 3.07% over the slot after a 13 dB drop at "
                          "leak shift 14, because a dense stream of peaks spends more than the gate predicts",
                   strict=True, raises=CheckFailed)
def test_cfr_slot_after_drop_active_leak14():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_slot", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="slot_after_drop_active_leak14")
