# One-LSB CFR peaks at the top level

import cocotb
import numpy as np

from tb.top import TopEnv
from tests.top_bittrue.bittrue_tests import run_case

import empty_peaks
import near_empty_peaks
from cfr_fix_tests import dac_samples


@cocotb.test()
async def one_lsb_peaks_hold_no_generator(dut):
    """Real peaks between peaks of one-LSB coefficients are cancelled as without those peaks."""
    env = TopEnv(dut)
    await env.start()
    config = empty_peaks.branch_config()
    with_lsb, without_lsb, quiet = near_empty_peaks.stimulus(config)
    env.log.info(f"{quiet} quiet lobes trimmed to one-LSB coefficients at threshold {empty_peaks.THRESHOLD}, "
                 f"a real peak every {empty_peaks.REAL_EVERY} lobes, guarantees {empty_peaks.GUARANTEE}")

    # Run both stimuli and compare each with the model
    failures = []
    seen = {}
    granted = {}
    for label, stimulus in (("with one-LSB peaks", with_lsb), ("without one-LSB peaks", without_lsb)):
        more, results, first = await run_case(env, label, [config], [stimulus], counters=True)
        failures += more
        result = results[0]
        if result is None:
            continue

        # Read the drop counters and the model's grants of the real peaks
        drops = [await env.regs.read_branch(0, "BR_CNT_PEAK_DROP", stage, 0) for stage in range(2)]
        near_empty = [near_empty_peaks.near_empty_count(result, stage) for stage in range(2)]
        peaks, taken = near_empty_peaks.real_grants(result, 0)
        granted[label] = dict(zip(peaks, taken))
        centres = empty_peaks.real_peak_samples(result.comb)
        samples = dac_samples(env, first[0], len(result.dac) // 2)
        seen[label] = empty_peaks.residuals(samples, centres)
        env.log.info(f"{label}: {len(centres)} real peaks, {sum(taken)} of {len(taken)} granted in stage 0, "
                     f"records {[len(r) for r in result.peaks]} of which one-LSB {near_empty}, group 0 drops "
                     f"{drops}, largest residual {np.nanmax(seen[label]):.0f}")
        if any(drops):
            failures.append(f"{label}: group 0 dropped {drops} peaks in stages 0 and 1")

    # Compare the real peaks of both runs
    if len(granted) == 2:
        first_run, second_run = granted.values()
        if first_run != second_run:
            lost = sorted(sample for sample, taken in second_run.items() if taken and not first_run.get(sample))
            failures.append(f"stage 0 grants {sum(first_run.values())} real peaks with the one-LSB peaks and "
                            f"{sum(second_run.values())} without them, first one lost at sample "
                            f"{lost[0] if lost else None}")
    if len(seen) == 2:
        first_run, second_run = seen.values()
        if len(first_run) != len(second_run):
            failures.append(f"{len(first_run)} real peaks with the one-LSB peaks, {len(second_run)} without")
        else:
            apart = np.nonzero(~(np.abs(first_run - second_run) <= empty_peaks.RESIDUAL_TOLERANCE))[0]
            if len(apart):
                index = int(apart[0])
                failures.append(f"{len(apart)} of {len(first_run)} real peaks leave at another level with the "
                                f"one-LSB peaks, first peak {index}: {first_run[index]:.0f} against "
                                f"{second_run[index]:.0f}")
    assert not failures, "\n".join(failures)
