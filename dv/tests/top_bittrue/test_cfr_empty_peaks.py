"""Empty CFR peaks beside real ones on the one-branch build"""

from pathlib import Path


def test_cfr_empty_peaks():
    from common.sim import run_top
    run_top("cfr_fix_tests", Path(__file__).parent, 1, build_name="fixes-empty-peaks",
            testcase="empty_peaks_hold_no_generator")
