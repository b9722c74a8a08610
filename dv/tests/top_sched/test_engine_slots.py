"""Consecutive slots on one branch and a retune beside adapting branches"""

from engine_top import run_tests


def test_engine_slots():
    run_tests("corner_tests", "engine-slots", ["back_to_back_slots", "retune_while_adapting"])
