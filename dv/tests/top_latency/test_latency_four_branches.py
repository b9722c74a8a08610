"""Latency of the default four-branch build"""

from pathlib import Path


def test_latency_four_branches():
    from common.sim import run
    run("sdf_top", "latency_tests", Path(__file__).parent, build_name="model-latency-4")
