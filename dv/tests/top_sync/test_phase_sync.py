"""NCO phase sync across the four branches"""

from pathlib import Path


def test_phase_sync():
    from common.sim import run_top
    run_top("sync_tests", Path(__file__).parent, 4, build_name="fixes-nco-sync",
            testcase=["sync_after_soft_reset", "sync_right_after_release", "sync_in_traffic"])
