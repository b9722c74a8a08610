"""Allocator tests of peaks that carry no pulse"""

from pathlib import Path

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, PeakRecord, run_stage
from model.cfr_peak import PEAK_LATENCY
from model.config import NUM_CARRIERS, CarrierConfig
from harness import Bench, stage_sources
from test_cfr import cfg_words, compare, compare_events, quiet_inputs, stage_settings

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY

# An excess of (1, 1) with a weight of 0x2000 rounds to a zero coefficient on every carrier
EMPTY_WEIGHT = 0x2000
EMPTY_ALPHA = ((1, 1), (0, 0))
REAL_ALPHA = ((2600, -1400), (0, 0))

# Real peaks of group 0 every 9 clocks keep its four free generators busy, with an empty peak between
FIRST_PEAK = 700
SPACING = 9
EMPTY_OFFSET = 4
REAL_PEAKS = 40


def empty_case(with_empty, empty_alpha=EMPTY_ALPHA):
    """Peak records of both stages: real group 0 peaks, with or without empty peaks between them."""
    peaks = {}
    for index in range(REAL_PEAKS):
        sample_clock = FIRST_PEAK + SPACING * index
        records = [(sample_clock, REAL_ALPHA)]
        if with_empty:
            records.append((sample_clock + EMPTY_OFFSET, empty_alpha))
        for record_sample, alpha in records:
            clock = record_sample + PEAK_LATENCY
            peaks[clock] = PeakRecord(clock=clock, slot=index % 2 if alpha is REAL_ALPHA else 1 - index % 2,
                                      owner=0, alpha=alpha)
    second = {clock + LATENCY: PeakRecord(clock=clock + LATENCY, slot=peak.slot, owner=peak.owner, alpha=peak.alpha)
              for clock, peak in peaks.items()}
    return [peaks, second]


async def mixed_peaks(dut, empty_alpha, kind):
    log = dut._log
    clocks = FIRST_PEAK + SPACING * REAL_PEAKS + 2 * LATENCY + 120
    inputs = quiet_inputs(clocks, seed=17)
    settings = [stage_settings(share=0xFFFF, leak_shift=10), stage_settings(leak_shift=10)]
    carriers = [CarrierConfig(cfr_weight=EMPTY_WEIGHT, evm_budget=0xFFFF, pulse_energy=1024)
                for _ in range(NUM_CARRIERS)]
    tables = [np.full(32, 8192, np.int64) for _ in range(NUM_CARRIERS)]
    for table in tables:
        table[0] = 16384
    mixed = empty_case(True, empty_alpha)
    plain = empty_case(False)
    log.info("%d real peaks of group 0 every %d clocks, %d %s peaks of excess %s between them, in both stages",
             REAL_PEAKS, SPACING, len(mixed[0]) - REAL_PEAKS, kind, empty_alpha[0])

    # Run with and without the empty peaks
    bench = Bench(dut)
    results = {}
    for name, peaks in (("with empty peaks", mixed), ("without empty peaks", plain)):
        log.info("RTL %s, %d clocks", name, clocks)
        await bench.start(cfg_words(settings), carriers, tables)
        results[name] = await bench.run(inputs, peaks, clocks, log=log)

    # Compare the two runs
    middle, out, drops, refusals = results["with empty peaks"]
    plain_middle, plain_out, plain_drops, plain_refusals = results["without empty peaks"]
    log.info("peaks dropped with empty peaks %s, without %s per stage", drops.sum(axis=(1, 2)).tolist(),
             plain_drops.sum(axis=(1, 2)).tolist())
    assert plain_drops.sum() == 0, "real peaks were dropped without any empty peak"
    assert drops.sum() == 0, "empty peaks took generators and real peaks were dropped"
    compare(log, "stage 0 output against the run without empty peaks", plain_middle, middle, 0, clocks)
    compare(log, "stage 1 output against the run without empty peaks", plain_out, out, 0, clocks)
    assert np.array_equal(refusals, plain_refusals), "budget refusals differ from the run without empty peaks"

    # Check against the model, which grants the real peaks only
    table_at = lambda clock: tables
    model0 = run_stage(0, inputs, list(mixed[0].values()), settings[0], carriers, table_at,
                       np.zeros(clocks, bool), clocks)
    model1 = run_stage(1, model0.out, list(mixed[1].values()), settings[1], carriers, table_at,
                       np.zeros(clocks, bool), clocks)
    compare(log, "stage 0 output", model0.out, middle, 0, clocks)
    compare(log, "stage 1 output", model1.out, out, 0, clocks)
    compare_events(log, "stage 0 budget_refusal", model0.refusal, refusals[0], 0, clocks)
    compare_events(log, "stage 1 budget_refusal", model1.refusal, refusals[1], 0, clocks)
    assert len(model0.grants) == REAL_PEAKS and len(model1.grants) == REAL_PEAKS, "the model granted empty peaks"
    log.info("%d grants per stage, every one a real peak", REAL_PEAKS)


@cocotb.test()
async def empty_peaks(dut):
    """Empty peaks between real peaks of the same group take no generator and change nothing."""
    await mixed_peaks(dut, EMPTY_ALPHA, "empty")


def test_cfr_empty_peaks():
    from common.sim import run
    sources = stage_sources()
    run("sdf_cfr_tb", "test_cfr_alloc", HERE, filelists=(), extra_sources=sources, build_name="cfr-stage",
        testcase="empty_peaks")
