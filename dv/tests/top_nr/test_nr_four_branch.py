# Identical NR frame on all four branches

from pathlib import Path

import cocotb
import pytest
import numpy as np

from nr.measure import papr
from nr.waveform import composite, load_plan
from nr_run import (EVM_MARGIN, PAPR_TARGET_DB, bring_up, frame_output, measure, play,
                    program_branches, settings_from_environment, snap_offsets)
from common.sim import CheckFailed

BRANCHES = 4
PLAN = "mixed"
SYMBOLS = 1
SETTINGS = settings_from_environment()


@cocotb.test()
async def four_branches_identical(dut):
    """Every branch gives the same DAC samples for the same frame and settings."""
    carriers = load_plan(PLAN, symbols=SYMBOLS)
    snap_offsets(carriers)
    dut._log.info("ideal composite of plan %s: %s", PLAN, papr(composite(carriers)))
    port, bench = await bring_up(dut, BRANCHES)
    await program_branches(dut, port, BRANCHES, carriers, SETTINGS)
    await play(dut, bench, BRANCHES, carriers)
    assert not bench.unresolved, f"unknown DAC outputs at clocks {bench.unresolved[:5]}"

    outputs = [bench.dac(branch) for branch in range(BRANCHES)]
    for branch in range(1, BRANCHES):
        assert np.array_equal(outputs[branch][0], outputs[0][0]), f"branch {branch} valid on other clocks"
        differing = np.nonzero(outputs[branch][1] != outputs[0][1])[0]
        assert len(differing) == 0, f"branch {branch} differs from branch 0 at sample {differing[0]}"
    dut._log.info("all %d branches bit-identical over %d samples", BRANCHES, len(outputs[0][1]))

    samples = frame_output(bench, 0, carriers)
    figure, results = measure(dut, samples, carriers, SETTINGS.budgets)
    failures = []
    if not figure.papr_db <= PAPR_TARGET_DB:
        failures.append(f"PAPR {figure.papr_db:.2f} dB above {PAPR_TARGET_DB} dB")
    for index, result in enumerate(results):
        limit = 100 * SETTINGS.budgets[index] + EVM_MARGIN
        if not result.percent <= limit:
            failures.append(f"carrier {index} EVM {result.percent:.3f}% above {limit:.2f}%")
    assert not failures, "; ".join(failures)


@pytest.mark.xfail(reason="known issue: PAPR above the 7.5 dB target over the one-symbol frame; "
                          "the branches are checked bit-identical first", strict=True, raises=CheckFailed)
def test_nr_four_branch():
    from common.sim import run_top
    run_top("test_nr_four_branch", Path(__file__).parent, BRANCHES, build_name="system-nr4")
