"""Hard and soft resets in a slot and in a slot-end swap"""

from engine_top import run_tests


def test_engine_resets():
    run_tests("corner_tests", "engine-resets", ["hard_reset_in_slot", "hard_reset_in_swap", "soft_reset_in_slot", "soft_reset_in_swap"])
