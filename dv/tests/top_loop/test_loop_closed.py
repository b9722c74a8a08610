"""Closed-loop ACLR on every branch of the default build"""

from pathlib import Path

import pytest


BRANCHES = range(4)


@pytest.mark.parametrize("branch", BRANCHES)
def test_loop_closed(branch):
    from common.sim import run_top
    run_top("loop_tests", Path(__file__).parent, 4, testcase=f"closed_loop_branch_{branch}")
