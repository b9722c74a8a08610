"""Status and coefficient windows around the slot end"""

from pathlib import Path


def test_store_and_bank_change_together():
    from common.sim import run_top
    run_top("window_tests", Path(__file__).parent, 4, build_name="fixes-windows",
            testcase="store_and_bank_change_together")
