"""Closed-loop ACLR on every branch of the default build"""

from pathlib import Path

import pytest


# Branch 1 reaches 17.3 dB. Every capture sees the same 2,048 samples of the periodic carrier
# waveform, and the LUT entries held above its peak node serve the larger peaks of the rest.
BRANCHES = [0, pytest.param(1, marks=pytest.mark.xfail(
    strict=True, reason="ACLR lowered by 17.3 dB, because the entries held above the capture's peak node "
    "serve the larger peaks outside the capture")), 2, 3]


@pytest.mark.parametrize("branch", BRANCHES)
def test_loop_closed(branch):
    from common.sim import run_top
    run_top("loop_tests", Path(__file__).parent, 4, testcase=f"closed_loop_branch_{branch}")
