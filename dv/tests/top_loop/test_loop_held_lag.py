"""Held delay register on the top level"""

from pathlib import Path


def test_loop_held_lag():
    from common.sim import run_top
    run_top("held_lag_tests", Path(__file__).parent, 4, testcase="held_lag_register")
