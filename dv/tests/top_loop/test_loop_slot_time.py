"""Slot work time at default sizes on the default build"""

from pathlib import Path


def test_loop_slot_time():
    from common.sim import run_top
    run_top("loop_tests", Path(__file__).parent, 4, testcase="slot_time_default")
