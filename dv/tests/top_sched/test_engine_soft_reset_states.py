"""Soft resets of the slot's branch in its ready step, in alignment and at the start of a slot"""

from engine_top import run_tests


def test_engine_soft_reset_states():
    run_tests("slot_state_tests", "engine-soft-reset-states", ["soft_resets_across_slots"])
