"""One accepted adaptation per sweep point, checked against lstsq"""

from pathlib import Path

import pytest

HERE = Path(__file__).parent


@pytest.mark.parametrize("basis_count,capture_length", [(8, 2048), (24, 2048), (24, 1024), (24, 8192)])
def test_loop_sweep_one_branch(basis_count, capture_length):
    from common.sim import run_top
    run_top("loop_tests", HERE, 1, testcase=f"sweep_{basis_count}_terms_{capture_length}_samples")


def test_loop_sweep_40_terms():
    # CFG.max_basis of 40 needs its own wrapper, because sdf_pkg has no such named config
    from common.sim import run
    run("sdf_loop_tb_top", "loop_tests", HERE, extra_sources=[HERE / "sdf_loop_tb_top.sv"],
        parameters={"NUM_BRANCHES": 1, "MAX_BASIS": 40}, testcase="sweep_40_terms_1024_samples",
        hierarchy=False)


@pytest.mark.parametrize("branches", [2, 3, 4])
def test_loop_sweep_branches(branches):
    from common.sim import run_top
    run_top("loop_tests", HERE, branches, testcase="sweep_24_terms_1024_samples")
