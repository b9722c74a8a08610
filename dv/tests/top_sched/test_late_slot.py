"""Status and trip charging around a slot stopped in its clock E - 1"""

from pathlib import Path

import pytest


@pytest.mark.parametrize("case", ["busy_through_late_start", "slot_after_stop_not_charged"])
def test_late_slot(case):
    from common.sim import run_top
    run_top("late_slot_tests", Path(__file__).parent, 4, build_name="fixes-late-slot", testcase=case)
