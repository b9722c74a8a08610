"""Silent, low-power, clipped and invalid captures"""

from engine_top import run_tests


def test_engine_refusals():
    run_tests("corner_tests", "engine-refusals", ["silent_and_low_power", "observation_saturation", "obs_valid_drop"])
