"""PA trips in mid-capture and mid-solve"""

from engine_top import run_tests


def test_engine_trips():
    run_tests("corner_tests", "engine-trips", ["trip_in_capture", "trip_in_solve"])
