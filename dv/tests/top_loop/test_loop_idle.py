"""Observation loop on the top level with adaptation disabled"""

from pathlib import Path

import pytest


@pytest.mark.parametrize("branches", [1, 4])
def test_loop_engine_idle(branches):
    from common.sim import run_top
    run_top("loop_tests", Path(__file__).parent, branches, testcase="engine_idle")
