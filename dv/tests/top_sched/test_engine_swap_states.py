"""Swaps of other branches in every step of a slot"""

from engine_top import run_tests


def test_engine_swap_states():
    run_tests("slot_state_tests", "engine-swap-states", ["swaps_across_slot"])
