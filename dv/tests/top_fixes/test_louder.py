"""Louder signal on a branch whose table is in service, on the one-branch build"""

from pathlib import Path

import pytest


@pytest.mark.xfail(strict=True, reason="known issue: with the loop PA's saturation at 0.8 times, every slot from "
                   "identity on the quiet carrier ends diverging with no clamped entry, so the louder signal is "
                   "never reached")
def test_louder():
    from common.sim import run_top
    run_top("louder_tests", Path(__file__).parent, 1, build_name="fixes-louder", testcase="louder_after_service")
