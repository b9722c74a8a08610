"""Louder signal on a branch whose table is in service, on the one-branch build"""

from pathlib import Path


def test_louder():
    from common.sim import run_top
    run_top("louder_tests", Path(__file__).parent, 1, build_name="fixes-louder", testcase="louder_after_service")
