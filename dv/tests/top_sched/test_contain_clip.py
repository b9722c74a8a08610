"""Fault containment: a clipped capture on one branch"""

from engine_top import run_tests


def test_contain_clip():
    run_tests("containment_tests", "contain-clip", ["contain_clip"])
