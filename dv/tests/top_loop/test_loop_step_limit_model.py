"""Step limit at low drive in the engine model"""

import numpy as np

from model import engine, fp32
from loop_model import measure_aclr
from test_loop_saturation_model import HeldLoop
from tests.top_fixes.drive_tests import CHANNEL_BANDWIDTH, peaked
from tests.top_fixes.louder_tests import QUIET_PEAK, QUIET_RMS, SATURATION_SCALE, STEP_LIMIT, UNITY_GAIN, composite

RESET_STEP_LIMIT = 0.25
ADAPTATIONS = 4
ACLR_GAIN_DB = 10.0


def louder_loop(step_limit):
    """Model loop of the louder-signal test, one period of its carrier repeated."""
    loop = HeldLoop(branch=0)
    loop.x = np.tile(composite(peaked(CHANNEL_BANDWIDTH, QUIET_RMS, QUIET_PEAK, 30), UNITY_GAIN), 8)
    loop.amplifier.saturation *= SATURATION_SCALE
    loop.settings.step_limit = step_limit
    print(f"PA saturation {loop.amplifier.saturation:.2f}, DPD input peaks at node {int(np.abs(loop.x).max()) >> 9}, "
          f"step limit {step_limit}")
    return loop


def run_slots(loop, count):
    for _ in range(count):
        slot = loop.slot()
        print(f"slot {len(loop.slots)}: {engine.OUTCOME_NAMES[slot.outcome]} {slot.stage}, step {slot.step:.3f}, "
              f"fit node {loop.solver.fit}, {loop.solver.clamped} clamped, before it {slot.aclr}", flush=True)
    return [slot.outcome for slot in loop.slots[-count:]]


def test_reset_limit_refuses_first_step():
    """At the reset limit the first step from identity on the compressing PA ends diverging at the step limit."""
    loop = louder_loop(RESET_STEP_LIMIT)
    run_slots(loop, 1)
    slot = loop.slots[0]
    assert slot.outcome == engine.OUTCOME_DIVERGING and slot.stage == "step limit"
    assert RESET_STEP_LIMIT < slot.step < fp32.from_bits(STEP_LIMIT)


def test_raised_limit_adapts():
    """With the louder-signal test's limit the quiet carrier adapts every slot and the ACLR falls by 10 dB."""
    loop = louder_loop(float(fp32.from_bits(STEP_LIMIT)))
    outcomes = run_slots(loop, ADAPTATIONS)
    first = loop.slots[0].aclr
    last = measure_aclr(loop.dac(), loop.amplifier)
    print(f"{first} with identity, then {last}")
    assert outcomes == [engine.OUTCOME_OK] * ADAPTATIONS
    assert first.worst_db - last.worst_db >= ACLR_GAIN_DB

