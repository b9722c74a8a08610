"""Slot grants where the bound overrides the weights"""

from engine_top import run_tests


def test_sched_heavy():
    run_tests("sched_tests", "sched-heavy", ["weights_heavy_one", "weights_heavy_two"])
