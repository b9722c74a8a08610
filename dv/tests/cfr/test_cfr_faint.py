"""Allocator tests of peaks whose parts are one LSB"""

from pathlib import Path

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, PeakRecord
from model.cfr_peak import PEAK_LATENCY
from model.config import NUM_CARRIERS, CarrierConfig
from harness import Bench, stage_sources
from test_cfr import cfg_words, quiet_inputs, run_both, stage_settings
from test_cfr_alloc import FIRST_PEAK, REAL_ALPHA, REAL_PEAKS, SPACING, mixed_peaks

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY

# An excess of (2, 2) with a weight of 0x2000 leaves every coefficient within one LSB of zero
FAINT_ALPHA = ((2, 2), (0, 0))

# Three group 0 carriers at a third and one group 1 carrier at one. An excess of (4, 0) in each group
# is owned by group 0, whose parts round to one LSB, while the group 1 part carries a pulse.
GROUPS = (0, 0, 0, 1)
WEIGHTS = (0x2AAB, 0x2AAB, 0x2AAB, 0x8000)
HANDED_ALPHA = ((4, 0), (4, 0))
HANDED_OFFSET = 4


@cocotb.test()
async def faint_peaks(dut):
    """Peaks of one LSB between real peaks of the same group take no generator and change nothing."""
    await mixed_peaks(dut, FAINT_ALPHA, "one-LSB")


def handed_case(with_handed):
    """Real group 0 peaks, with or without peaks between them whose only pulse is in group 1."""
    peaks = {}
    for index in range(REAL_PEAKS):
        sample_clock = FIRST_PEAK + SPACING * index
        clock = sample_clock + PEAK_LATENCY
        peaks[clock] = PeakRecord(clock=clock, slot=index % 2, owner=0, alpha=REAL_ALPHA)
        if with_handed:
            clock += HANDED_OFFSET
            peaks[clock] = PeakRecord(clock=clock, slot=1 - index % 2, owner=0, alpha=HANDED_ALPHA)
    second = {clock + LATENCY: PeakRecord(clock=clock + LATENCY, slot=peak.slot, owner=peak.owner, alpha=peak.alpha)
              for clock, peak in peaks.items()}
    return [peaks, second]


@cocotb.test()
async def faint_owner_peaks(dut):
    """Peaks whose owner group's parts are one LSB go to the other group and leave the owner's generators free."""
    log = dut._log
    clocks = FIRST_PEAK + SPACING * REAL_PEAKS + 2 * LATENCY + 120
    inputs = quiet_inputs(clocks, seed=23)
    inputs.group[:] = GROUPS
    settings = [stage_settings(share=0xFFFF, leak_shift=10), stage_settings(leak_shift=10)]
    carriers = [CarrierConfig(cfr_weight=weight, evm_budget=0xFFFF, pulse_energy=1024) for weight in WEIGHTS]
    tables = [np.full(32, 8192, np.int64) for _ in range(NUM_CARRIERS)]
    for table in tables:
        table[0] = 16384
    log.info("%d real peaks of group 0 every %d clocks, each followed by a group 0 peak of excess %s in both "
             "groups, whose only pulse is in group 1", REAL_PEAKS, SPACING, HANDED_ALPHA[0])

    # Run with the handed peaks against the model, then without them
    bench = Bench(dut)
    await bench.start(cfg_words(settings), carriers, tables)
    mixed = handed_case(True)
    model0, model1, middle, out, drops, _ = await run_both(bench, log, inputs, mixed, settings, carriers,
                                                           lambda clock: tables, clocks)
    log.info("RTL without the handed peaks")
    await bench.start(cfg_words(settings), carriers, tables)
    plain_middle, plain_out, plain_drops, _ = await bench.run(inputs, handed_case(False), clocks, log=log)

    # Check the owners, the drops and the group 0 carriers
    handed = [record for record, peak in mixed[0].items() if peak.alpha == HANDED_ALPHA]
    owners = [model0.owners.get(record) for record in handed]
    log.info("model owners of the %d handed peaks in stage 0: %d in group 1", len(handed), owners.count(1))
    log.info("peaks dropped per stage and group: %s, without the handed peaks %s",
             drops.sum(axis=1).tolist(), plain_drops.sum(axis=1).tolist())
    assert owners.count(1) == len(handed), "a peak with no group 0 pulse stayed with group 0"
    assert drops[:, :, 0].sum() == 0, "peaks with no group 0 pulse held group 0's generators"
    assert plain_drops.sum() == 0, "real peaks were dropped without the handed peaks"
    for name, rtl, plain in (("stage 0", middle, plain_middle), ("stage 1", out, plain_out)):
        for part in ("ci", "cq"):
            assert np.array_equal(getattr(rtl, part)[:, :3], getattr(plain, part)[:, :3]), \
                f"{name} cancellation of the group 0 carriers differs from the run without the handed peaks"
    log.info("group 0 carriers cancelled exactly as without the handed peaks")


def test_cfr_faint_peaks():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_faint", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="faint_peaks")


def test_cfr_faint_owner_peaks():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_faint", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="faint_owner_peaks")
