"""Delay probe in the engine model loop"""

import numpy as np
import pytest

from model import engine
from tests.top_loop import step_cases
from tests.top_loop.louder_tests import LOUDER_GAIN, UNITY_GAIN
from tests.top_loop.loop_model import ModelLoop
from tests.top_loop.step_cases import COMPRESSION, LOOPS, compressing_loop

# First memory tap that pulls the integer search to the lower lag
STARVING_TAP = -0.08 + 0.03j
WHOLE_DELAY = 16
STARVING_FRACTIONS = (0.53, 0.55, 0.575, 0.6, 0.625)
STARVING_PAS = {
    "nominal 1": lambda: ModelLoop(branch=1),
    "quiet": lambda: compressing_loop(UNITY_GAIN),
    "louder": lambda: compressing_loop(LOUDER_GAIN),
    "driven 1": lambda: step_cases.driven_loop(1),
    "gain 1.38": lambda: compressing_loop(round(1.38 * UNITY_GAIN)),
    "gain 1.96": lambda: compressing_loop(round(1.96 * UNITY_GAIN)),
}
STARVING_CASES = [(pa, fraction) for pa in STARVING_PAS for fraction in STARVING_FRACTIONS]

# Sound delay of the loop models, phase 7 of the whole delay
SOUND_EIGHTHS = 8 * WHOLE_DELAY + 3
PROBE_EIGHTHS = SOUND_EIGHTHS + 1
ADAPTED_BY = 2
COMPRESSED_SLOTS = 4

VALID = 1 << 16
PROBE = 1 << 17
PROBED = 1 << 18


def starving_loop(pa, fraction):
    loop = STARVING_PAS[pa]()
    taps = [list(row) for row in loop.amplifier.taps]
    taps[0][1] = STARVING_TAP
    loop.amplifier.taps = tuple(tuple(row) for row in taps)
    loop.receiver_delay = WHOLE_DELAY + fraction
    return loop


def compress(y):
    """Observation compressed above a fraction of its peak, as the step cases compress it."""
    magnitude = np.abs(y)
    top = COMPRESSION * magnitude.max()
    y = np.where(magnitude > top, y * top / np.maximum(magnitude, 1.0), y)
    return np.round(y.real) + 1j * np.round(y.imag)


def run_slot(loop, label):
    slot = loop.slot()
    print(f"{label}, slot {len(loop.slots)}{' (probe)' if slot.probe else ''}: "
          f"{engine.OUTCOME_NAMES[slot.outcome]} {slot.stage}, delay {slot.delay_eighths / 8}, "
          f"step {slot.step:.4f}, ENG_BR_LAG {loop.lag.word:#07x}", flush=True)
    return slot


@pytest.mark.parametrize("pa,fraction", STARVING_CASES)
def test_starving_adapts(pa, fraction):
    """A branch whose search takes the lower lag adapts by its second slot, through a probe if refused."""
    loop = starving_loop(pa, fraction)
    label = f"{pa}, loop delay {WHOLE_DELAY + fraction}"
    first = run_slot(loop, label)
    if first.outcome == engine.OUTCOME_OK:
        assert loop.lag.word == VALID | first.delay_eighths, "held delay not set by the first slot"
        return
    assert first.outcome == engine.OUTCOME_DIVERGING and first.stage == "step limit"
    assert first.delay_eighths == SOUND_EIGHTHS, "refusal off phase 7 of the lower lag"
    assert loop.lag.word == VALID | PROBE | PROBE_EIGHTHS, "no probe after a refusal on phase 7"

    # Take the probe delay in the next slot
    second = run_slot(loop, label)
    print(f"{label}: probe step over refused step {second.step / first.step:.3f}")
    assert second.probe and len(loop.slots) == ADAPTED_BY
    assert second.outcome == engine.OUTCOME_OK, "probe slot refused"
    assert second.delay_eighths == PROBE_EIGHTHS, "probe slot off phase 0 of the upper lag"
    assert loop.lag.word == VALID | PROBED | PROBE_EIGHTHS, "probed delay not held"


def test_starving_keeps_probed_delay():
    """The drive test's starving branch keeps the probed delay in the slot after the probe."""
    loop = starving_loop("driven 1", 0.575)
    for _ in range(3):
        run_slot(loop, "driven 1, loop delay 16.575")
    assert [slot.outcome for slot in loop.slots] == [engine.OUTCOME_DIVERGING] + [engine.OUTCOME_OK] * 2
    assert [slot.probe for slot in loop.slots] == [False, True, False]
    assert loop.lag.word == VALID | PROBED | PROBE_EIGHTHS


@pytest.mark.parametrize("name", list(LOOPS))
def test_sound_loop_starts_no_probe(name):
    """A loop model with sound captures learns its delay in the first slot and keeps it."""
    loop = LOOPS[name]()
    for _ in range(2):
        slot = run_slot(loop, name)
        assert slot.outcome == engine.OUTCOME_OK and not slot.probe
        assert loop.lag.word == VALID | SOUND_EIGHTHS


def test_compressed_probe_refused():
    """Every probe slot of a loop model whose captures are all compressed is refused and clears VALID."""
    probes, ratios = 0, []
    for name in LOOPS:
        loop = LOOPS[name]()
        loop.observe = compress
        for _ in range(COMPRESSED_SLOTS):
            slot = run_slot(loop, f"compressed {name}")
            if slot.probe:
                probes += 1
                ratios.append(slot.step / loop.slots[-2].step)
                assert slot.outcome != engine.OUTCOME_OK, f"{name}: compressed probe slot accepted"
                assert not loop.lag.word & (VALID | PROBE | PROBED), f"{name}: refused probe left {loop.lag.word:#x}"
    print(f"{probes} probe slots, probe step over refused step {min(ratios):.3f} to {max(ratios):.3f}")
    assert probes, "no compressed slot started a probe"


def test_register_rules():
    """ENG_BR_LAG of the model against the write and record rules, as the register file test drives them."""
    lag = engine.HeldLag()

    def refuse(eighths=SOUND_EIGHTHS):
        lag.copy()
        lag.record(False, engine.OUTCOME_DIVERGING, eighths, False, 111, solver_diverging=True)

    # Start a probe, ignore writes without a strobe and end it with a success
    refuse()
    assert lag.word == VALID | PROBE | PROBE_EIGHTHS
    lag.write(0x7_0123, strobe=0)
    lag.clear(strobe=0)
    _, probe = lag.copy()
    lag.write(0, strobe=0)
    lag.record(probe, engine.OUTCOME_OK, PROBE_EIGHTHS + 1, True, 111)
    assert lag.word == VALID | PROBED | (PROBE_EIGHTHS + 1)

    # Clear VALID with PROBE on a write without byte 2, or keep the probe delay with it
    lag.clear()
    refuse()
    lag.write(0xFF00_0000, strobe=0b1000)
    assert lag.word == PROBE_EIGHTHS
    refuse()
    lag.write(VALID, strobe=0b0100)
    assert lag.word == VALID | PROBE_EIGHTHS

    # Let a write from clock W on win over the record, and start no probe next to D_last
    lag.clear()
    refuse()
    _, probe = lag.copy()
    lag.write(VALID | 0x222, strobe=0b0111)
    lag.record(probe, engine.OUTCOME_OK, PROBE_EIGHTHS, True, 111)
    assert lag.word == VALID | 0x222
    lag.clear()
    refuse(8 * 110 + 3)
    assert lag.word == 0x222
    refuse(8 * 109 + 3)
    assert lag.word == VALID | PROBE | (8 * 109 + 4)
