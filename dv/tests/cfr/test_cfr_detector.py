"""CFR stages with the real peak detector, checked against the model on the detector's records."""

from pathlib import Path

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, run_stage
from model.cfr_peak import PEAK_LATENCY, interpolate
from harness import Bench, stage_sources
from signals import carrier_settings, make_inputs
from test_cfr import PLANS, band_tables, cfg_words, compare, compare_events, stage_settings, static_table

HERE = Path(__file__).resolve().parent


def owned_peak(grid, n):
    """Largest magnitude of the four grid points 4n - 2 to 4n + 1 that sample n owns."""
    return max(abs(grid[m]) for m in range(4 * n - 2, 4 * n + 2))


def papr_db(values):
    power = np.abs(values) ** 2
    return float(10 * np.log10(np.quantile(power, 0.9999) / np.mean(power)))


@cocotb.test()
async def detector_frames(dut):
    """Two stages on a four-carrier frame, bit-true against the model on the detected peaks."""
    log = dut._log
    clocks = 3200
    inputs, _ = make_inputs(PLANS, clocks, seed=51)
    tables = band_tables(PLANS)
    carriers = carrier_settings(PLANS, tables)
    settings = [stage_settings(share=0x8000, leak_shift=10), stage_settings(leak_shift=10)]
    x = (inputs.xi + 1j * inputs.xq).reshape(-1)
    rms = float(np.sqrt(np.mean(np.abs(x) ** 2)))
    thresholds = (int(2.4 * rms), int(2.1 * rms))
    log.info("composite rms %.0f, thresholds %s", rms, thresholds)

    bench = Bench(dut, injected=False)
    await bench.start(cfg_words(settings, thresholds=thresholds, pulse_len=8), carriers, tables)
    middle, out, drops, refusals = await bench.run(inputs, [{}, {}], clocks, log=log)
    records = bench.records
    log.info("detector records: stage 0 %d, stage 1 %d", len(records[0]), len(records[1]))
    assert len(records[0]) > 10, "stage 0 detector found too few peaks for the test"

    # Every record points at the sample that owns its interpolated peak
    for stage, bus in ((0, inputs), (1, middle)):
        grid_i, grid_q = interpolate((bus.xi + 1j * bus.xq).reshape(-1))
        grid = grid_i + 1j * grid_q
        for record in records[stage]:
            sample = 2 * (record.clock - PEAK_LATENCY) + record.slot
            level = abs(complex(*record.alpha[0]) + complex(*record.alpha[1])) + thresholds[stage]
            nearest = owned_peak(grid, sample)
            assert abs(nearest - level) <= 0.02 * level + 4, (
                f"stage {stage} record in clock {record.clock}: sample {sample} owns a peak of "
                f"{nearest:.0f}, the record's excess implies {level:.0f}")
    log.info("every record lies on the sample that owns its peak")

    model0 = run_stage(0, inputs, records[0], settings[0], carriers, static_table(tables),
                       np.zeros(clocks, bool), clocks)
    model1 = run_stage(1, model0.out, records[1], settings[1], carriers, static_table(tables),
                       np.zeros(clocks, bool), clocks)
    compare(log, "stage 0 output", model0.out, middle, 0, clocks)
    compare(log, "stage 1 output", model1.out, out, 0, clocks)
    compare_events(log, "stage 0 peak_drop", model0.drop, drops[0], 0, clocks)
    compare_events(log, "stage 1 peak_drop", model1.drop, drops[1], 0, clocks)
    compare_events(log, "stage 0 budget_refusal", model0.refusal, refusals[0], 0, clocks)
    compare_events(log, "stage 1 budget_refusal", model1.refusal, refusals[1], 0, clocks)

    first = 2 * STAGE_LATENCY + 100
    before = x[2 * 100:2 * (clocks - first)]
    after = (out.xi + 1j * out.xq).reshape(-1)[2 * first:]
    log.info("PAPR at 0.01%%: %.2f dB at the input, %.2f dB after both stages (short frame, for "
             "information only)", papr_db(before), papr_db(after))


def test_cfr_detector():
    from common.sim import run
    sources = stage_sources(detector=True)
    run("sdf_cfr_tb", "test_cfr_detector", HERE, filelists=(), extra_sources=sources,
        build_name="cfr-detector")
