"""Fault containment: a clipped capture and a diverging solve on one branch"""

from engine_top import run_tests


def test_contain_capture():
    run_tests("containment_tests", "contain-capture", ["contain_clip", "contain_diverge"])
