"""Latency of the one-branch build"""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def test_latency_one_branch():
    from common.sim import run
    run("sdf_tb_top", "latency_tests", Path(__file__).parent,
        extra_sources=[ROOT / "dv" / "tb" / "sdf_tb_top.sv"],
        parameters={"NUM_BRANCHES": 1}, build_name="model-latency-1")
