"""Marks of the closed-loop tests"""

import pytest

# Remove once the scheduler, capture, alignment and job sequencer are connected in sdf_top
ENGINE_ABSENT = pytest.mark.xfail(
    strict=True, reason="the adaptation engine is not connected at sdf_top, so the engine "
    "registers and windows are unmapped and the sw/sdf_regs.h names are missing")
