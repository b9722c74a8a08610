"""Status and trip charging of a slot that starts late after a rollback"""

from pathlib import Path

import pytest


@pytest.mark.xfail(strict=True, reason="known issue: an event in a slot's last clock ends it as a timeout, so no "
                                       "slot starts late and the case cannot be set up")
@pytest.mark.parametrize("case", ["busy_through_late_start", "late_slot_not_charged"])
def test_late_slot(case):
    from common.sim import run_top
    run_top("late_slot_tests", Path(__file__).parent, 4, build_name="fixes-late-slot", testcase=case)
