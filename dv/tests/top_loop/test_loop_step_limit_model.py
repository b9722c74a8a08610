"""Step limit at low and high drive in the engine model"""

import numpy as np
import pytest

from model import engine
from loop_model import measure_aclr
from test_loop_saturation_model import HeldLoop
from tests.top_loop.drive_tests import CHANNEL_BANDWIDTH, peaked
from tests.top_loop.louder_tests import LOUDER_GAIN, QUIET_PEAK, QUIET_RMS, SATURATION_SCALE, UNITY_GAIN, composite
from tests.top_loop.step_cases import LOOPS, compressing_loop, first_steps

RESET_STEP_LIMIT = 0.0625
PASSING = (None, "eighth")
REFUSED = ("quarter", "half", "sample", "compressed")
SWEEP_POINTS = 16
ADAPTATIONS = 4
ACLR_GAIN_DB = 10.0


def diagonal_energy(accum, result, mu):
    """mu^2 sum R[t][t] |delta[t]|^2 / Ex in float64."""
    delta = np.asarray(result.delta)
    diagonal = np.array([accum.gram[(t, t)][0] for t in range(len(delta))], dtype=np.float64)
    return mu * mu * float(np.sum(diagonal * np.abs(delta) ** 2)) / accum.x_energy


def check_steps(name, results):
    """Outcomes at the reset limit and the bound against the diagonal energy."""
    failures = []
    for fault, (settings, accum, result) in results.items():
        bound = diagonal_energy(accum, result, float(np.float32(settings.mu)))
        print(f"{name}, {fault or 'sound'}: peak node {accum.peak_node}, step {result.step:.4f} "
              f"({result.step / bound:.2f} of the diagonal energy), {engine.OUTCOME_NAMES[result.outcome]}",
              flush=True)
        if not bound / 4 < result.step <= bound * (1 + 2.0 ** -16):
            failures.append(f"{fault}: step {result.step:.4g} outside a quarter to once {bound:.4g}")
        if fault in PASSING and result.outcome != engine.OUTCOME_OK:
            failures.append(f"{fault}: {engine.OUTCOME_NAMES[result.outcome]} {result.stage}")
        if fault in REFUSED and (result.outcome != engine.OUTCOME_DIVERGING or result.stage != "step limit"):
            failures.append(f"{fault}: {engine.OUTCOME_NAMES[result.outcome]} {result.stage}, step {result.step:.4g}")
    return failures


def test_reset_value():
    assert engine.Settings().step_limit == RESET_STEP_LIMIT


@pytest.mark.parametrize("name", list(LOOPS))
def test_first_steps(name):
    """Sound first steps pass the reset limit, and steps of faulty captures are refused."""
    failures = check_steps(name, first_steps(name, PASSING + REFUSED))
    assert not failures, "; ".join(failures)


@pytest.mark.parametrize("gain", np.round(np.geomspace(UNITY_GAIN, 1.03 * LOUDER_GAIN, SWEEP_POINTS)).astype(int))
def test_drive_sweep(gain):
    """Sound first steps from node 30 to node 60 on the compressing PA pass, a compressed observation does not."""
    LOOPS[f"gain {gain}"] = lambda: compressing_loop(int(gain))
    failures = check_steps(f"gain {gain}", first_steps(f"gain {gain}", PASSING + ("quarter", "compressed")))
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
