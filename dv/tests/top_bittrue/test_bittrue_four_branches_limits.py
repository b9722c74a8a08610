"""Bit-true group limit and underflow on every branch of the default build"""

from pathlib import Path

TESTS = ["group_power_limit", "underflow_gaps"]


def test_bittrue_four_branches_limits():
    from common.sim import run
    run("sdf_top", "bittrue_tests", Path(__file__).parent, build_name="model-bittrue-4-limits", testcase=TESTS)
