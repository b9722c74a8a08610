"""Budget gate meters and hold at extreme leaks, power steps and full-scale energy"""

from pathlib import Path

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, BUCKET_MAX
from model.config import NUM_CARRIERS
from signals import CarrierPlan, carrier_settings, evm, find_peaks, make_inputs
from test_cfr import PLANS, band_tables, cfg_words, run_both, stage_settings, static_table
from harness import Bench, stage_sources

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY
FULL_ENERGY = 0xFFFFFFFF


def later_peaks(peaks, shift, last):
    """The same peaks for stage 1, one stage later."""
    return {clock + shift: peak.__class__(clock=clock + shift, slot=peak.slot, owner=peak.owner, alpha=peak.alpha)
            for clock, peak in peaks.items() if clock + shift < last}


def compare_raw(log, name, model, rtl):
    """The raw composite that leaves a stage, against the model."""
    for field in ("rxi", "rxq", "rx0i", "rx0q"):
        expected, seen = getattr(model, field), getattr(rtl, field)
        if not np.array_equal(expected, seen):
            clock = int(np.argwhere(expected != seen)[0][0])
            raise AssertionError(f"{name} raw composite {field} differs first in clock {clock}: expected "
                                 f"{expected[clock].tolist()}, seen {seen[clock].tolist()}")
    log.info("%s raw composite matches the model", name)


async def stepped_run(dut, leak, steps, clocks, first_peak, budget, seed, level=1.5):
    """Both stages on carriers with power steps, peaks from first_peak on, bit-true against the model."""
    log = dut._log
    inputs, signals = make_inputs(PLANS, clocks, seed, gain_steps=steps)
    tables = band_tables(PLANS)
    carriers = carrier_settings(PLANS, tables, budget=budget)
    settings = [stage_settings(share=0xC000, leak_shift=leak), stage_settings(leak_shift=leak)]
    rms = float(np.sqrt(np.mean(inputs.xi.astype(float) ** 2 + inputs.xq.astype(float) ** 2)))
    peaks = find_peaks(inputs, threshold=level * rms, spacing=4, first=first_peak, last=clocks - LATENCY - 40)
    second = later_peaks(peaks, LATENCY, clocks - LATENCY - 40)
    log.info("leak shift %d, steps %s, %d peaks from clock %d, budget %#06x", leak, steps, len(peaks),
             first_peak, budget)
    bench = Bench(dut)
    await bench.start(cfg_words(settings), carriers, tables)
    model0, model1, middle, out, _, refusals = await run_both(
        bench, log, inputs, [peaks, second], settings, carriers, static_table(tables), clocks)
    compare_raw(log, "stage 0", model0.out, middle)
    compare_raw(log, "stage 1", model1.out, out)
    return inputs, signals, carriers, model0, model1, out, refusals


@cocotb.test()
async def leak_extremes(dut):
    """Leak shifts of 0, 1, 2 and 31 with a power rise and a drop under dense peaks."""
    log = dut._log
    clocks = 900
    steps = {0: (400, 10.0), 1: (400, -13.0)}
    for leak in (0, 1, 2, 31):
        _, _, _, model0, model1, _, refusals = await stepped_run(dut, leak, steps, clocks, 150, 0x0300, 81 + leak)
        state = model0.state
        fast = np.array(state["fast"][:clocks, 0], dtype=object)
        slow = np.array(state["slow"][:clocks, 0], dtype=object)
        log.info("leak shift %d: refusals per stage %s, largest slow meter %d, largest fast meter %d",
                 leak, refusals.sum(axis=(1, 2)).tolist(), max(slow), max(fast))
        assert refusals[0].sum() > 0, f"leak shift {leak}: the gate never refused"


@cocotb.test()
async def power_steps(dut):
    """A rise of 10 dB and drops of 3, 13 and 20 dB on quiet carriers, then dense peaks."""
    log = dut._log
    leak = 8
    step = 6 << leak
    clocks = step + (11 << leak) + 2 * LATENCY + 40
    steps = {0: (step, 10.0), 1: (step, -3.0), 2: (step, -13.0), 3: (step, -20.0)}
    _, signals, carriers, _, _, out, refusals = await stepped_run(dut, leak, steps, clocks, step, 0x0666, 91)
    usable = clocks - 2 * LATENCY
    for carrier in range(NUM_CARRIERS):
        cancel = (out.ci + 1j * out.cq)[2 * LATENCY:clocks, carrier, :]
        windows = [(step, step + (1 << leak)), (step, step + (4 << leak)), (step, usable)]
        values = [evm(cancel, signals[carrier][:usable], first, last) for first, last in windows]
        log.info("carrier %d, step %+.0f dB: EVM of both stages %s over %s clocks after the step "
                 "(budget %.2f%%, %d refusals)", carrier, steps[carrier][1],
                 ", ".join(f"{100 * value:.2f}%" for value in values),
                 ", ".join(str(last - first) for first, last in windows),
                 100 * carriers[carrier].evm_budget / 65536, int(refusals[:, :, carrier].sum()))


@cocotb.test()
async def meter_saturation(dut):
    """Full-scale energy for 2**16 clocks saturates both meters at leak shift 31, then peaks arrive."""
    log = dut._log
    leak = 31
    clocks = (1 << 16) + 700
    first_peak = (1 << 16) + 100
    plans = [CarrierPlan(plan.offset_hz, plan.bandwidth_hz, 1500, plan.group) for plan in PLANS]
    inputs, _ = make_inputs(plans, clocks, 101)

    # Drive full-scale energy words on carriers 0 and 2 whatever their samples
    inputs.energy[:, 0] = FULL_ENERGY
    inputs.energy[:, 2] = FULL_ENERGY
    tables = band_tables(plans)
    carriers = carrier_settings(plans, tables, budget=0x0010)
    settings = [stage_settings(share=0xFFFF, leak_shift=leak), stage_settings(leak_shift=leak)]
    rms = float(np.sqrt(np.mean(inputs.xi.astype(float) ** 2 + inputs.xq.astype(float) ** 2)))
    peaks = find_peaks(inputs, threshold=1.2 * rms, spacing=4, first=first_peak, last=clocks - LATENCY - 40)
    second = later_peaks(peaks, LATENCY, clocks - LATENCY - 40)
    log.info("%d clocks at full-scale energy on carriers 0 and 2, %d peaks from clock %d", clocks, len(peaks),
             first_peak)
    bench = Bench(dut)
    await bench.start(cfg_words(settings), carriers, tables)
    model0, _, _, _, _, refusals = await run_both(bench, log, inputs, [peaks, second], settings, carriers,
                                                  static_table(tables), clocks)
    state = model0.state
    for carrier in (0, 2):
        saturated = [name for name in ("slow", "fast") if state[name][first_peak, carrier] == BUCKET_MAX]
        log.info("carrier %d: meters saturated at the first peak: %s, allowance %d", carrier, saturated,
                 state["allowance"][first_peak, carrier])
        assert saturated == ["slow", "fast"], f"carrier {carrier}: meters not saturated"
    fractions = sum(1 for _, carrier, shift, _ in model0.admissions if carrier in (0, 2) and shift > 0)
    log.info("%d refusals in stage 0, %d fractions on the saturated carriers", int(refusals[0].sum()), fractions)
    assert refusals[0][:, [0, 2]].sum() > 0, "the saturated carriers were never refused"


def test_cfr_meters():
    from common.sim import run
    sources = stage_sources()
    run("sdf_cfr_tb", "test_cfr_meters", HERE, filelists=(), extra_sources=sources, build_name="cfr-stage")
