"""Fault containment: a diverging solve on one branch"""

from engine_top import run_tests


def test_contain_diverge():
    run_tests("containment_tests", "contain-diverge", ["contain_diverge"])
