"""Closed loop at full drive on every branch of the default build"""

from pathlib import Path


def test_drive():
    from common.sim import run_top
    run_top("drive_tests", Path(__file__).parent, 4, build_name="fixes-drive", testcase="full_drive_every_branch")
