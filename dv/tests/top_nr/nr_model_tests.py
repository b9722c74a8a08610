# NR frames on the one-branch top against the reference model

import time

import cocotb
import numpy as np

from model.branch import documented_latency
from nr.measure import band_evm, evm, papr
from nr.program import CfrSettings, branch_config
from nr.waveform import load_plan
from tb.scenario import mismatches, recorded
from tb.top import TopEnv
from tests.top_bittrue.bittrue_tests import run_case

from nr_run import EVM_MARGIN, TUNED

SYMBOLS = 3
LOWEST_DB = 6.6

# Thresholds low enough that both groups of plan adjacent cancel
ADJACENT_DB = 7.0
ADJACENT_BUDGETS = ((0.05, 0.01), (0.01, 0.05))


def settings(threshold_db, budgets):
    return CfrSettings(threshold_db=(threshold_db, threshold_db), share=TUNED["share"],
                       pulse_len=TUNED["pulse_len"], leak_shift=TUNED["leak_shift"], budgets=list(budgets))


async def frame_against_model(env, label, carriers, chosen, band=False):
    """Run one frame, compare the DAC with the model and measure every carrier; returns failures and figures.

    With band true the checked EVM is the error in each carrier's band against the composite before CFR.
    """
    config = branch_config(carriers, chosen)
    stimulus = [carrier.samples for carrier in carriers]
    started = time.time()
    failures, results, first = await run_case(env, label, [config], [stimulus], counters=True)
    result = results[0]
    if result is None:
        return failures + [f"{label}: no model result"], None, []
    env.log.info(f"{label}: stream and model took {time.time() - started:.0f} s")

    # Measure the design's own DAC samples
    expected = np.zeros((len(result.dac) // 2, 2))
    _, got, missing = mismatches(recorded(env, 0), first[0], documented_latency(), expected)
    if missing:
        return failures + [f"{label}: {missing} DAC clocks not recorded"], None, []
    samples = got.reshape(-1)
    measured = [evm(samples, carrier, config.carriers[index].freq) for index, carrier in enumerate(carriers)]
    start = min(m.delay for m in measured)
    figure = papr(samples[start:start + 6 * len(carriers[0].samples)])
    env.log.info(f"{label}: {figure}")

    # Check every carrier against its own budget
    reference = np.asarray(result.comb["x"]).reshape(-1)[:len(samples)]
    checked = []
    for index, (carrier, value) in enumerate(zip(carriers, measured)):
        limit = 100 * chosen.budgets[index] + EVM_MARGIN
        in_band = band_evm(samples, reference, carrier, config.carriers[index].freq,
                           np.mean(np.abs(carrier.samples) ** 2))
        percent = in_band if band else value.percent
        checked.append(percent)
        env.log.info(f"{label}: carrier {index} ({carrier.bandwidth_mhz} MHz, group {carrier.group}) {value}, "
                     f"in its band {in_band:.3f}%, limit {limit:.2f}%")
        if not percent <= limit:
            failures.append(f"{label}: carrier {index} EVM {percent:.3f}% above {limit:.2f}%")
    return failures, result, checked


def admitted_parts(result):
    """Parts that either stage admitted, per carrier, from the model's events."""
    counts = [0] * 4
    for events in result.cfr_events:
        for _, carrier, gamma_i, gamma_q in events.admitted:
            if gamma_i or gamma_q:
                counts[carrier] += 1
    return counts


async def mixed_at(dut, threshold_db):
    env = TopEnv(dut)
    await env.start()
    carriers = load_plan("mixed", symbols=SYMBOLS)
    label = f"plan mixed, {SYMBOLS} symbols, thresholds {threshold_db} dB"
    failures, _, _ = await frame_against_model(env, label, carriers, settings(threshold_db, [0.025] * 4))
    assert not failures, "\n".join(failures)


@cocotb.test()
async def mixed_lowest(dut):
    """Plan mixed at the lowest threshold of the sweep, bit-true, every carrier within its budget."""
    await mixed_at(dut, LOWEST_DB)


@cocotb.test()
async def mixed_best(dut):
    """Plan mixed at the tuned thresholds, bit-true, every carrier within its budget."""
    await mixed_at(dut, TUNED["threshold_db"][0])


@cocotb.test()
async def adjacent_uneven_budgets(dut):
    """Plan adjacent with budgets of 5% and 1% both ways round, bit-true, every carrier within its budget."""
    env = TopEnv(dut)
    await env.start()
    carriers = load_plan("adjacent", symbols=SYMBOLS)
    failures = []
    for group_budgets in ADJACENT_BUDGETS:
        budgets = [group_budgets[carrier.group] for carrier in carriers]
        label = (f"plan adjacent, budgets {100 * group_budgets[0]:.0f}% and {100 * group_budgets[1]:.0f}% "
                 f"in groups 0 and 1, thresholds {ADJACENT_DB} dB")
        more, result, _ = await frame_against_model(env, label, carriers, settings(ADJACENT_DB, budgets), band=True)
        failures += more
        if result is None:
            continue

        # Make sure that both groups cancel, or the case shows nothing
        counts = admitted_parts(result)
        env.log.info(f"{label}: parts admitted per carrier {counts}")
        for index, count in enumerate(counts):
            if not count:
                failures.append(f"{label}: carrier {index} admitted no part, so the case does not test it")
    assert not failures, "\n".join(failures)
