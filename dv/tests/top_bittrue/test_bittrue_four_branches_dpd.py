"""Bit-true DPD and protection on every branch of the default build"""

from pathlib import Path

# The bank sequence tests run on the one-branch build only, because each loads two LUT
# sets per branch over the one APB port.
TESTS = ["dpd_path", "protection_peak_trip", "protection_mean_trip"]


def test_bittrue_four_branches_dpd():
    from common.sim import run
    run("sdf_top", "bittrue_tests", Path(__file__).parent, build_name="model-bittrue-4-dpd", testcase=TESTS)
