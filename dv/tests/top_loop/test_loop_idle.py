"""Observation loop on the top level with adaptation disabled"""

from pathlib import Path


def test_loop_engine_idle():
    from common.sim import run_top
    run_top("loop_tests", Path(__file__).parent, 1, testcase="engine_idle")
