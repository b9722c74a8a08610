"""Refusals after a swap: a clipped capture rolls back, a silent one leaves the comparison pending"""

from engine_top import run_tests


def test_engine_rollback():
    run_tests("corner_tests", "engine-rollback", ["clip_after_swap_rolls_back", "silent_after_swap_keeps_pending"])
