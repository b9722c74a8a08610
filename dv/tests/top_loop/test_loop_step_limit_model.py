"""Step limit at low and high drive in the engine model"""

import numpy as np
import pytest

from model import engine
from loop_model import measure_aclr
from test_loop_saturation_model import HeldLoop
from tests.top_fixes.drive_tests import CHANNEL_BANDWIDTH, peaked
from tests.top_fixes.louder_tests import QUIET_PEAK, QUIET_RMS, SATURATION_SCALE, UNITY_GAIN, composite
from tests.top_loop.step_cases import LOOPS, first_steps

RESET_STEP_LIMIT = 0.0625
PASSING = (None, "eighth")
REFUSED = ("quarter", "half", "sample", "compressed")
ADAPTATIONS = 4
ACLR_GAIN_DB = 10.0


def diagonal_energy(accum, result, mu):
    """mu^2 sum R[t][t] |delta[t]|^2 / R[0][0] in float64."""
    delta = np.asarray(result.delta)
    diagonal = np.array([accum.gram[(t, t)][0] for t in range(len(delta))], dtype=np.float64)
    return mu * mu * float(np.sum(diagonal * np.abs(delta) ** 2)) / diagonal[0]


def test_reset_value():
    assert engine.Settings().step_limit == RESET_STEP_LIMIT


@pytest.mark.parametrize("name", list(LOOPS))
def test_first_steps(name):
    """Sound first steps pass the reset limit at every drive, and steps of faulty captures are refused."""
    failures = []
    for fault, (settings, accum, result) in first_steps(name, PASSING + REFUSED).items():
        bound = diagonal_energy(accum, result, float(np.float32(settings.mu)))
        print(f"{name}, {fault or 'sound'}: peak node {accum.peak_node}, step {result.step:.4f} "
              f"({result.step / bound:.2f} of the diagonal energy), {engine.OUTCOME_NAMES[result.outcome]}",
              flush=True)
        if not bound / 4 < result.step < 4 * bound:
            failures.append(f"{fault}: step {result.step:.4g} not within a factor of 4 of {bound:.4g}")
        if fault in PASSING and result.outcome != engine.OUTCOME_OK:
            failures.append(f"{fault}: {engine.OUTCOME_NAMES[result.outcome]} {result.stage}")
        if fault in REFUSED and (result.outcome != engine.OUTCOME_DIVERGING or result.stage != "step limit"):
            failures.append(f"{fault}: {engine.OUTCOME_NAMES[result.outcome]} {result.stage}, step {result.step:.4g}")
    assert not failures, "; ".join(failures)


def test_reset_limit_adapts():
    """At the reset limit the quiet carrier on the compressing PA adapts every slot and the ACLR falls by 10 dB."""
    loop = HeldLoop(branch=0)
    loop.x = np.tile(composite(peaked(CHANNEL_BANDWIDTH, QUIET_RMS, QUIET_PEAK, 30), UNITY_GAIN), 8)
    loop.amplifier.saturation *= SATURATION_SCALE
    assert loop.settings.step_limit == RESET_STEP_LIMIT
    print(f"PA saturation {loop.amplifier.saturation:.2f}, DPD input peaks at node {int(np.abs(loop.x).max()) >> 9}")
    for _ in range(ADAPTATIONS):
        slot = loop.slot()
        print(f"slot {len(loop.slots)}: {engine.OUTCOME_NAMES[slot.outcome]} {slot.stage}, step {slot.step:.4f}, "
              f"before it {slot.aclr}", flush=True)
    first = loop.slots[0].aclr
    last = measure_aclr(loop.dac(), loop.amplifier)
    print(f"{first} with identity, then {last}")
    assert [slot.outcome for slot in loop.slots] == [engine.OUTCOME_OK] * ADAPTATIONS
    assert first.worst_db - last.worst_db >= ACLR_GAIN_DB
