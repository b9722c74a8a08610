"""Closed loop of the engine model near full-scale drive"""

import numpy as np
import pytest

from model import engine
from loop_model import CARRIER_RATE, CARRIER_RMS, CHANNEL_BANDWIDTH, measure_aclr
from tb.loop import band_limited, loop_amplifiers
from test_loop_saturation_model import HeldLoop

# DPD input RMS and PA saturation scale at which the captures reach node 56 and more, and the PA
# compresses by 0.8 to 1.1 dB at node 56
DRIVE_RMS = 11000
SATURATION_SCALE = 1.6
PEAK_NODE = 56

ADAPTATIONS = 10
MAX_SLOTS = 16
ACLR_GAIN_DB = 20.0
LOUDER_SLOTS = 6


def driven_amplifier(branch):
    amplifier = loop_amplifiers(4)[branch]
    amplifier.saturation *= SATURATION_SCALE
    return amplifier


class FixedStart:
    """Stand-in for the loop's generator that starts every capture at the same sample."""

    def __init__(self, start):
        self.start = start

    def integers(self, low, high):
        return self.start


def loud_capture_start(x, length, usable):
    """First capture start from 1,000 on whose stream reaches PEAK_NODE."""
    for start in range(1000, len(x) - length, 97):
        if min(int(np.abs(x[start + 3:start + 3 + usable]).max()), 32767) >> 9 >= PEAK_NODE:
            return start
    raise AssertionError("no capture reaches the peak node")


def run_slots(loop, count, label):
    accepted = 0
    for _ in range(count):
        slot = loop.slot()
        accepted += slot.outcome == engine.OUTCOME_OK
        print(f"{label} slot {len(loop.slots)}: {engine.OUTCOME_NAMES[slot.outcome]} {slot.stage}, fit node "
              f"{loop.solver.fit}, node limit {loop.solver.limit}, {loop.solver.clamped} clamped, "
              f"before it {slot.aclr}", flush=True)
    return accepted


@pytest.mark.parametrize("branch", range(4))
def test_model_loop_full_drive(branch):
    """At peak node 56 and more with the PA compressing, ten adaptations lower the ACLR by 20 dB."""
    loop = HeldLoop(branch=branch)
    loop.x = band_limited(1 << 16, CHANNEL_BANDWIDTH, DRIVE_RMS, CARRIER_RATE * 6, loop.seed)
    loop.amplifier = driven_amplifier(branch)
    usable = engine.usable_count(loop.capture_length, loop.settings)
    loop.rng = FixedStart(loud_capture_start(loop.x, loop.capture_length, usable))
    print(f"branch {branch}: PA saturation {loop.amplifier.saturation:.3f}, capture at {loop.rng.start}")

    accepted = 0
    while accepted < ADAPTATIONS and len(loop.slots) < MAX_SLOTS:
        accepted += run_slots(loop, 1, f"branch {branch}")
        assert loop.solver.fit >= PEAK_NODE + 1 or loop.slots[-1].outcome != engine.OUTCOME_OK
    first = loop.slots[0].aclr
    last = measure_aclr(loop.dac(), loop.amplifier)
    print(f"branch {branch}: {accepted} accepted in {len(loop.slots)} slots, {first} with identity, then {last}, "
          f"{first.worst_db - last.worst_db:.1f} dB lower")
    assert accepted == ADAPTATIONS
    assert first.worst_db - last.worst_db >= ACLR_GAIN_DB


@pytest.mark.parametrize("branch", [0, 3])
def test_model_loop_louder_signal(branch):
    """A table adapted at the closed-loop test's drive adapts to a signal of full-scale drive."""
    loop = HeldLoop(branch=branch)
    loop.amplifier = driven_amplifier(branch)
    quiet = run_slots(loop, ADAPTATIONS, f"branch {branch} at RMS {CARRIER_RMS}")
    fit = loop.solver.branches[0].fit
    print(f"branch {branch}: {quiet} accepted, table in service fits up to node {fit}")
    assert quiet >= ADAPTATIONS - 2 and fit < PEAK_NODE

    # Raise the drive as a newly enabled carrier would
    loop.x = band_limited(1 << 16, CHANNEL_BANDWIDTH, DRIVE_RMS, CARRIER_RATE * 6, loop.seed)
    before = measure_aclr(loop.dac(), loop.amplifier)
    louder = run_slots(loop, LOUDER_SLOTS, f"branch {branch} at RMS {DRIVE_RMS}")
    after = measure_aclr(loop.dac(), loop.amplifier)
    fit = loop.solver.branches[0].fit
    print(f"branch {branch}: {louder} of {LOUDER_SLOTS} accepted, fit node {fit}, {before} with the old table, "
          f"then {after}")
    assert louder >= LOUDER_SLOTS - 2
    assert fit > PEAK_NODE - 10
    assert after.worst_db <= before.worst_db - 10
