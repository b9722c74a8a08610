"""NR frames on the one-branch build against the reference model"""

from pathlib import Path


def run_case(testcase):
    from common.sim import run_top
    run_top("nr_model_tests", Path(__file__).parent, 1, build_name="system-nr1", testcase=testcase)


def test_nr_model_mixed_lowest():
    run_case("mixed_lowest")


def test_nr_model_mixed_best():
    run_case("mixed_best")


def test_nr_model_adjacent():
    run_case("adjacent_uneven_budgets")
