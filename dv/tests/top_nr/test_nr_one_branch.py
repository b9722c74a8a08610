# PAPR and EVM on NR-like frames, one-branch build

import os
from pathlib import Path

import cocotb
import pytest

from nr.measure import papr
from nr.waveform import composite, load_plan
from nr_run import (bring_up, check_evm, check_papr, frame_output, measure, play, program_branches,
                    settings_from_environment)
from common.sim import CheckFailed, write_figures

PLAN = "mixed"
RAW_SYMBOLS = 2
CFR_SYMBOLS = int(os.environ.get("SDF_NR_SYMBOLS", "8"))
RAW_EVM_LIMIT = 0.3
SETTINGS = settings_from_environment()


@cocotb.test()
async def raw_composite(dut):
    """Without CFR the output keeps the composite's PAPR and every carrier demodulates cleanly."""
    carriers = load_plan(PLAN, symbols=RAW_SYMBOLS)
    reference = papr(composite(carriers))
    dut._log.info("ideal composite of plan %s: %s", PLAN, reference)

    port, bench = await bring_up(dut, 1)
    await program_branches(dut, port, 1, carriers)
    await play(dut, bench, 1, carriers)
    samples = frame_output(bench, 0, carriers)
    figure, results = measure(dut, samples, carriers, name="raw")

    assert abs(figure.papr_db - reference.papr_db) < 0.25, \
        f"raw PAPR {figure.papr_db:.2f} dB, ideal composite {reference.papr_db:.2f} dB"
    for index, result in enumerate(results):
        assert result.percent < RAW_EVM_LIMIT, f"carrier {index} EVM {result.percent:.3f}% without CFR"


@cocotb.test()
async def cfr_papr_evm(dut):
    """With both CFR stages on, measure the PAPR at 0.01% CCDF and every carrier's EVM for their own checks."""
    carriers = load_plan(PLAN, symbols=CFR_SYMBOLS)
    reference = papr(composite(carriers))
    dut._log.info("ideal composite of plan %s: %s", PLAN, reference)

    port, bench = await bring_up(dut, 1)
    await program_branches(dut, port, 1, carriers, SETTINGS)
    await play(dut, bench, 1, carriers)
    samples = frame_output(bench, 0, carriers)
    figure, results = measure(dut, samples, carriers, SETTINGS.budgets, name="cfr")

    for stage in range(2):
        drops = [await port.read_branch(0, "SDF_BR_CNT_PEAK_DROP", stage, group) for group in range(2)]
        refusals = [await port.read_branch(0, "SDF_BR_CNT_BUDGET_REFUSAL", stage, carrier)
                    for carrier in range(4)]
        dut._log.info("stage %d: peak drops %s, budget refusals %s", stage, drops, refusals)
    dut._log.info("PAPR %.2f dB (raw %.2f dB), EVM %s", figure.papr_db, reference.papr_db,
                  ", ".join(f"{result.percent:.3f}%" for result in results))
    write_figures(papr_db=figure.papr_db, raw_papr_db=reference.papr_db,
                  evm_percent=[result.percent for result in results], budgets=SETTINGS.budgets)


def test_nr_one_branch_raw():
    from common.sim import ROOT, run
    run("sdf_tb_top", "test_nr_one_branch", Path(__file__).parent,
        extra_sources=(ROOT / "dv" / "tb" / "sdf_tb_top.sv",), parameters={"NUM_BRANCHES": 1},
        build_name="system-nr1", testcase="raw_composite")


@pytest.fixture(scope="module")
def cfr_frame():
    from common.sim import ROOT, run, run_figures
    return run_figures(run, "sdf_tb_top", "test_nr_one_branch", Path(__file__).parent,
                       extra_sources=(ROOT / "dv" / "tb" / "sdf_tb_top.sv",), parameters={"NUM_BRANCHES": 1},
                       build_name="system-nr1", testcase="cfr_papr_evm")


def test_nr_one_branch_cfr_evm(cfr_frame):
    check_evm(cfr_frame)


@pytest.mark.xfail(reason="known issue: PAPR above the 7.5 dB target at 0.01% CCDF", strict=True,
                   raises=CheckFailed)
def test_nr_one_branch_cfr_papr(cfr_frame):
    check_papr(cfr_frame)
