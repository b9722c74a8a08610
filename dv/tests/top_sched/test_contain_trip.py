"""Fault containment: a PA trip on one branch"""

from engine_top import run_tests


def test_contain_trip():
    run_tests("containment_tests", "contain-trip", ["contain_trip"])
