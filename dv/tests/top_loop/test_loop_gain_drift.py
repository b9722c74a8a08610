"""Linear gain hold after a gain drift"""

from pathlib import Path

import numpy as np

from model import engine, fp32
from loop_model import LOOP_BASIS_COUNT, ModelLoop
from loop_tests import (CONVERGE_ADAPTATIONS, DRIFT, DRIFT_BRANCH, RECORD_GAIN_SPREAD, RESTORE_ADAPTATIONS,
                        record_gain)

RECORD_SAMPLES = 40000


def model_gain(loop):
    return record_gain(loop.dac(RECORD_SAMPLES), loop.x[:RECORD_SAMPLES])


def test_model_gain_drift():
    """In the model loop, adaptations bring a scaled and rotated table back to the programmed gain."""
    loop = ModelLoop(branch=DRIFT_BRANCH)
    for _ in range(CONVERGE_ADAPTATIONS):
        slot = loop.slot()
        print(f"converging: {engine.OUTCOME_NAMES[slot.outcome]}, {slot.aclr}")
        assert slot.outcome == engine.OUTCOME_OK
    converged = model_gain(loop)

    # Scale and rotate the current coefficients
    for t, (re, im) in enumerate(loop.solver.branches[0].coefficients(LOOP_BASIS_COUNT)):
        value = complex(float(re), float(im)) * DRIFT
        loop.solver.host_write(0, 0, t, 0, fp32.to_bits(np.float32(value.real)))
        loop.solver.host_write(0, 0, t, 1, fp32.to_bits(np.float32(value.imag)))
    ratio = model_gain(loop) / converged
    print(f"converged gain {converged:.5f}, moved by {ratio:.5f}")
    assert abs(converged - 1) <= RECORD_GAIN_SPREAD
    assert abs(ratio - DRIFT) <= RECORD_GAIN_SPREAD

    # Adapt and measure the gain over a long record
    for adaptation in range(RESTORE_ADAPTATIONS):
        slot = loop.slot()
        gain = model_gain(loop)
        print(f"adaptation {adaptation + 1} after the drift: {engine.OUTCOME_NAMES[slot.outcome]}, "
              f"gain {abs(gain):.5f} at {np.angle(gain):+.5f} rad")
        assert slot.outcome == engine.OUTCOME_OK
        assert abs(gain - 1) <= RECORD_GAIN_SPREAD


# Run on the one-branch build, because the test adapts and records branch 0 alone and the
# other three branches of the default build only add simulation time
def test_loop_gain_drift():
    from common.sim import run_top
    run_top("loop_tests", Path(__file__).parent, 1, testcase="gain_drift")
