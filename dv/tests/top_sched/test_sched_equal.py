"""Slot grants with equal weights, with and without refused slots"""

from engine_top import run_tests


def test_sched_equal():
    run_tests("sched_tests", "sched-equal", ["equal_weights", "equal_weights_refused"])
