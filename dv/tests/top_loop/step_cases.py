"""First captures of the loop models, sound and faulty, for the step limit"""

import copy

import numpy as np

from model import engine
from tb.loop import Receiver
from tests.top_loop import drive_tests
from tests.top_loop.louder_tests import LOUDER_GAIN, QUIET_PEAK, QUIET_RMS, SATURATION_SCALE, UNITY_GAIN, composite
from tests.top_loop.loop_model import ModelLoop

# Compress the observation above this fraction of its peak
COMPRESSION = 0.6

# Delay faults in eighths of a sample, added to the alignment's result
DELAY_FAULTS = {"eighth": 1, "quarter": 2, "half": 4, "sample": 8}


def nominal_loop(branch):
    return ModelLoop(branch=branch)


def compressing_loop(gain):
    """Carrier of the louder-signal test on its PA, at 0.72 of full scale."""
    loop = ModelLoop(branch=0)
    waveform = drive_tests.peaked(drive_tests.CHANNEL_BANDWIDTH, QUIET_RMS, QUIET_PEAK, 30)
    loop.x = np.tile(composite(waveform, gain), 8)
    loop.amplifier.saturation *= SATURATION_SCALE
    return loop


def driven_loop(branch):
    """Wide carrier of the drive test on its PA, at 1.6 times the nominal saturation."""
    loop = ModelLoop(branch=branch)
    waveform = drive_tests.peaked(drive_tests.CHANNEL_BANDWIDTH, drive_tests.WIDE_RMS, drive_tests.WIDE_PEAK,
                                  30 + branch)
    loop.x = np.tile(composite(waveform, UNITY_GAIN), 8)
    loop.amplifier.saturation *= drive_tests.SATURATION_SCALE
    return loop


LOOPS = {
    "quiet": lambda: compressing_loop(UNITY_GAIN),
    "louder": lambda: compressing_loop(LOUDER_GAIN),
    **{f"nominal {branch}": (lambda branch=branch: nominal_loop(branch)) for branch in range(4)},
    **{f"driven {branch}": (lambda branch=branch: driven_loop(branch)) for branch in range(4)},
}


def shift_delay(aligned, eighths):
    """Move the aligned delay later by a number of eighths."""
    phase = aligned.phase + eighths
    aligned.lag += phase // 8
    aligned.phase = phase % 8


def first_capture(name):
    """Loop and aligned capture of the first slot from identity."""
    loop = LOOPS[name]()
    u = loop.dac()
    receiver = Receiver(delay=loop.receiver_delay, noise_rms=loop.noise_rms, seed=0)
    y = receiver(loop.amplifier(u.astype(np.complex128)))
    start = int(loop.rng.integers(100, len(u) - loop.capture_length - 100))
    return loop, loop.x[start:start + loop.capture_length], y[start:start + loop.capture_length]


def faulty_sums(loop, x, y, fault=None):
    """Accumulator result of one capture with one fault applied."""

    # Compress the observation
    if fault == "compressed":
        magnitude = np.abs(y)
        top = COMPRESSION * magnitude.max()
        y = np.where(magnitude > top, y * top / np.maximum(magnitude, 1.0), y)
        y = np.round(y.real) + 1j * np.round(y.imag)

    # Align, misalign and accumulate
    settings = loop.settings
    aligned = engine.align(x, y, settings)
    assert aligned.outcome == engine.OUTCOME_OK, f"{fault}: alignment {engine.OUTCOME_NAMES[aligned.outcome]}"
    if fault in DELAY_FAULTS:
        shift_delay(aligned, DELAY_FAULTS[fault])
    usable = engine.usable_count(loop.capture_length, settings)
    e = engine.aligned_error(x, y, aligned, usable)
    return engine.accumulate(x[3:3 + usable], e, settings.basis, loop.basis_count, engine.default_lags())


def first_steps(name, faults):
    """Model solves of the first capture from identity at the reset step limit, one per fault."""
    loop, x, y = first_capture(name)
    settings = copy.copy(loop.settings)
    settings.step_limit = engine.Settings().step_limit
    results = {}
    for fault in faults:
        accum = faulty_sums(loop, x, y, fault)
        workspace = dict(accum.words)
        state = copy.deepcopy(loop.solver.branches[0])
        result = engine.solve(settings, accum.x_energy, accum.e_energy, accum.diag_log2, workspace, state)
        results[fault] = (settings, accum, result)
    return results
