"""One accepted adaptation per sweep point, checked against lstsq"""

from pathlib import Path

import pytest

HERE = Path(__file__).parent

# Branch count of the build that also holds 40 basis terms
WIDE_BRANCHES = 2


def run_wide(testcase):
    """Run a sweep point on two branches with CFG.max_basis of 40.

    The 40-term point and the 2-branch point share this build, because either needs
    only its own setting and the whole-top builds cost far more than their runs.
    """
    from common.sim import run
    run("sdf_loop_tb_top", "loop_tests", HERE, extra_sources=[HERE / "sdf_loop_tb_top.sv"],
        parameters={"NUM_BRANCHES": WIDE_BRANCHES, "MAX_BASIS": 40}, testcase=testcase, hierarchy=False)


@pytest.mark.parametrize("basis_count,capture_length", [(8, 2048), (24, 2048), (24, 1024), (24, 8192)])
def test_loop_sweep_one_branch(basis_count, capture_length):
    from common.sim import run_top
    run_top("loop_tests", HERE, 1, testcase=f"sweep_{basis_count}_terms_{capture_length}_samples")


def test_loop_sweep_40_terms():
    # CFG.max_basis of 40 needs its own wrapper, because sdf_pkg has no such named config
    run_wide("sweep_40_terms_1024_samples")


@pytest.mark.parametrize("branches", [2, 3, 4])
def test_loop_sweep_branches(branches):
    from common.sim import run_top
    if branches == WIDE_BRANCHES:
        run_wide("sweep_24_terms_1024_samples")
    else:
        run_top("loop_tests", HERE, branches, testcase="sweep_24_terms_1024_samples")
