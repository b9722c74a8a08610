"""Coefficient state and the active table read around a slot-end swap"""

from engine_top import run_tests


def test_engine_status():
    run_tests("status_tests", "engine-status", ["coefficients_follow_table"])
