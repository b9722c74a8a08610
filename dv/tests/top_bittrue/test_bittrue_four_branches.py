"""Bit-true combiner on every branch of the default build"""

from pathlib import Path

# The other tests of this build run from their own files, so that they can run in parallel.
TESTS = ["combiner_path", "combiner_saturation"]


def test_bittrue_four_branches():
    from common.sim import run
    run("sdf_top", "bittrue_tests", Path(__file__).parent, build_name="model-bittrue-4", testcase=TESTS)
