"""Slot grants with feasible unequal weights"""

from engine_top import run_tests


def test_sched_weighted():
    run_tests("sched_tests", "sched-weighted", ["weights_two_one_one", "weights_four_two_one_one"])
