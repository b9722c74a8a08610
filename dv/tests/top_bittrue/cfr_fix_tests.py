# CFR corner cases at the top level

import cocotb
import numpy as np

from model.branch import documented_latency
from model.cfr_cancel import coefficient
from tb.scenario import mismatches, recorded
from tb.top import TopEnv
from tests.top_bittrue.bittrue_tests import run_case

import empty_peaks


def dac_samples(env, first, count):
    """DAC samples of branch 0 by model bus clock, NaN where none was recorded."""
    expected = np.zeros((count, 2))
    _, got, _ = mismatches(recorded(env, 0), first, documented_latency(), expected)
    return got.reshape(-1)


@cocotb.test()
async def empty_peaks_hold_no_generator(dut):
    """Real peaks between peaks with zero coefficients are cancelled as without those peaks."""
    env = TopEnv(dut)
    await env.start()
    config = empty_peaks.branch_config()
    with_empty, without_empty, quiet = empty_peaks.stimulus(config)
    env.log.info(f"{quiet} quiet lobes trimmed to zero coefficients at threshold {empty_peaks.THRESHOLD}, "
                 f"a real peak every {empty_peaks.REAL_EVERY} lobes, guarantees {empty_peaks.GUARANTEE}")

    # Run both stimuli and compare each with the model
    failures = []
    seen = {}
    for label, stimulus in (("with empty peaks", with_empty), ("without empty peaks", without_empty)):
        more, results, first = await run_case(env, label, [config], [stimulus], counters=True)
        failures += more
        result = results[0]
        if result is None:
            continue
        drops = [await env.regs.read_branch(0, "BR_CNT_PEAK_DROP", stage, 0) for stage in range(2)]
        empty = [sum(1 for record in records if all(
            coefficient(part, empty_peaks.WEIGHT, 0) == (0, 0) for part in record.alpha))
            for records in result.peaks]
        centres = empty_peaks.real_peak_samples(result.comb)
        samples = dac_samples(env, first[0], len(result.dac) // 2)
        seen[label] = empty_peaks.residuals(samples, centres)
        env.log.info(f"{label}: {len(centres)} real peaks, records {[len(r) for r in result.peaks]} of which "
                     f"empty {empty}, group 0 drops {drops}, largest residual {np.nanmax(seen[label]):.0f}")
        if any(drops):
            failures.append(f"{label}: group 0 dropped {drops} peaks in stages 0 and 1")

    # Compare the real peaks of both runs
    if len(seen) == 2:
        first_run, second_run = seen.values()
        if len(first_run) != len(second_run):
            failures.append(f"{len(first_run)} real peaks with the empty ones, {len(second_run)} without")
        else:
            apart = np.nonzero(~(np.abs(first_run - second_run) <= empty_peaks.RESIDUAL_TOLERANCE))[0]
            if len(apart):
                index = int(apart[0])
                failures.append(f"{len(apart)} of {len(first_run)} real peaks leave at another level with the "
                                f"empty peaks, first peak {index}: {first_run[index]:.0f} against "
                                f"{second_run[index]:.0f}")
    assert not failures, "\n".join(failures)
