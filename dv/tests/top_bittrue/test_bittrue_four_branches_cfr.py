"""Bit-true CFR on every branch of the default build"""

from pathlib import Path

TESTS = ["cfr_path"]


def test_bittrue_four_branches_cfr():
    from common.sim import run
    run("sdf_top", "bittrue_tests", Path(__file__).parent, build_name="model-bittrue-4-cfr", testcase=TESTS)
