"""Bit-true combiner and CFR on every branch of the default build"""

from pathlib import Path

TESTS = ["combiner_path", "combiner_saturation", "cfr_path", "group_power_limit", "underflow_gaps",
         "retune_and_gain_step", "group_reassignment"]


def test_bittrue_four_branches():
    from common.sim import run
    run("sdf_top", "bittrue_tests", Path(__file__).parent, build_name="model-bittrue-4", testcase=TESTS)
