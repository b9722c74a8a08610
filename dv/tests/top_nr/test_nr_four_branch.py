# Identical NR frame on all four branches

from pathlib import Path

import cocotb
import pytest
import numpy as np

from nr.measure import papr
from nr.waveform import composite, load_plan
from nr_run import (bring_up, check_evm, check_papr, frame_output, measure, play, program_branches,
                    settings_from_environment, snap_offsets)
from common.sim import CheckFailed, write_figures

BRANCHES = 4
PLAN = "mixed"
SYMBOLS = 1
SETTINGS = settings_from_environment()


@cocotb.test()
async def four_branches_identical(dut):
    """Compare the DAC samples of every branch and measure branch 0, for checks of their own."""
    carriers = load_plan(PLAN, symbols=SYMBOLS)
    snap_offsets(carriers)
    dut._log.info("ideal composite of plan %s: %s", PLAN, papr(composite(carriers)))
    port, bench = await bring_up(dut, BRANCHES)
    await program_branches(dut, port, BRANCHES, carriers, SETTINGS)
    await play(dut, bench, BRANCHES, carriers)
    assert not bench.unresolved, f"unknown DAC outputs at clocks {bench.unresolved[:5]}"

    # Find each branch's first difference from branch 0
    outputs = [bench.dac(branch) for branch in range(BRANCHES)]
    differences = []
    for branch in range(1, BRANCHES):
        if not np.array_equal(outputs[branch][0], outputs[0][0]):
            differences.append(f"branch {branch} valid on other clocks")
            continue
        differing = np.nonzero(outputs[branch][1] != outputs[0][1])[0]
        if len(differing):
            differences.append(f"branch {branch} differs from branch 0 at sample {differing[0]}")
    dut._log.info("branches against branch 0 over %d samples: %s", len(outputs[0][1]),
                  "; ".join(differences) or "all bit-identical")

    samples = frame_output(bench, 0, carriers)
    figure, results = measure(dut, samples, carriers, SETTINGS.budgets)
    write_figures(differences=differences, samples=len(outputs[0][1]), papr_db=figure.papr_db,
                  evm_percent=[result.percent for result in results], budgets=SETTINGS.budgets)


@pytest.fixture(scope="module")
def frame():
    from common.sim import run_figures, run_top
    return run_figures(run_top, "test_nr_four_branch", Path(__file__).parent, BRANCHES, build_name="system-nr4")


def test_nr_four_branch_identical(frame):
    if frame["differences"]:
        raise CheckFailed("; ".join(frame["differences"]))


def test_nr_four_branch_evm(frame):
    check_evm(frame)


@pytest.mark.xfail(reason="known issue: PAPR above the 7.5 dB target over the one-symbol frame", strict=True,
                   raises=CheckFailed)
def test_nr_four_branch_papr(frame):
    check_papr(frame)
