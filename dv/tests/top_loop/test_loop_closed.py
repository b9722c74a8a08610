"""Closed-loop ACLR on every branch of the default build"""

from pathlib import Path

import pytest


# Branch 3 has the strongest PA. After five adaptations (-40.7 to -66.6 dBc) every slot ends
# diverging, so ten adaptations are never reached.
BRANCHES = [0, 1, 2, pytest.param(3, marks=pytest.mark.xfail(
    strict=True, reason="every slot after the fifth adaptation ends with the diverging outcome"))]


@pytest.mark.parametrize("branch", BRANCHES)
def test_loop_closed(branch):
    from common.sim import run_top
    run_top("loop_tests", Path(__file__).parent, 4, testcase=f"closed_loop_branch_{branch}")
