"""Engine ownership, invalid coefficients and a manual swap after a cancelled slot"""

from engine_top import run_tests


def test_engine_ownership():
    run_tests("corner_tests", "engine-ownership", ["entry_loaded_refused", "ownership_refusals", "disable_then_manual_swap"])
