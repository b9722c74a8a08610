"""Job sequencer beside swaps of other branches, and under soft resets, in every slot state"""

from pathlib import Path


def test_job_seq_states():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_job_seq_tb", "job_seq_states", here,
        filelists=("rtl/common.f", "rtl/ctrl.f"),
        extra_sources=(here / "sdf_job_seq_tb.sv",),
        build_name="job-seq")
