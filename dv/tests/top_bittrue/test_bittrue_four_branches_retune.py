"""Bit-true retune and group changes on every branch of the default build"""

from pathlib import Path

TESTS = ["retune_and_gain_step", "group_reassignment"]


def test_bittrue_four_branches_retune():
    from common.sim import run
    run("sdf_top", "bittrue_tests", Path(__file__).parent, build_name="model-bittrue-4-retune", testcase=TESTS)
