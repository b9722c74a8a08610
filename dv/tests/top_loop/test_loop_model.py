"""Loop models and the closed loop on the reference model"""

import numpy as np
import pytest

from model import engine, fp32
from tb.loop import (CHUNK_CLOCKS, Receiver, RfSwitch, StreamingAmplifier, band_limited, loop_amplifiers)
from loop_model import (CHANNEL_BANDWIDTH, CARRIER_RMS, CHECK_LAMBDA, ModelLoop, check_step, identity_coefficients,
                        rebuild)

ADAPTATIONS = 10
ACLR_GAIN_DB = 20.0


def test_streaming_amplifier_matches_block():
    """The PA run in chunks gives the same output as one call on the whole signal."""
    amplifier = loop_amplifiers(4)[2]
    x = band_limited(4096, CHANNEL_BANDWIDTH, CARRIER_RMS, 737.28e6, seed=3)
    streaming = StreamingAmplifier(amplifier)
    chunks = [streaming(part) for part in np.split(x, 4096 // (2 * CHUNK_CLOCKS))]
    print(f"largest difference {np.max(np.abs(np.concatenate(chunks) - amplifier(x))):.3g}")
    np.testing.assert_allclose(np.concatenate(chunks), amplifier(x), atol=1e-6)


def align_receiver(delay, gain, phase):
    x = band_limited(1 << 14, CHANNEL_BANDWIDTH, CARRIER_RMS, 737.28e6, seed=4)
    receiver = Receiver(delay=delay, gain=gain, phase=phase, noise_rms=CARRIER_RMS * gain / 31.6)
    y = np.concatenate([receiver(part) for part in np.split(x, 64)])
    settings = engine.Settings(lag_first=int(delay) - 8, lag_blocks=1)
    result = engine.align(x[4000:6048], y[4000:6048], settings)
    assert result.outcome == engine.OUTCOME_OK, f"alignment outcome {result.outcome}"
    measured = result.correlation / result.x_energy
    print(f"receiver delay {delay}: found {result.delay_eighths / 8} samples (lag {result.lag}, "
          f"phase {result.phase}), gain {abs(measured):.4f}, phase {np.angle(measured):.4f} rad")
    return result, measured


@pytest.mark.parametrize("delay,gain,phase", [(16.375, 0.7, 0.9), (40.8, 1.3, -2.5), (23.5, 0.45, 3.0)])
def test_receiver_recovered_by_alignment(delay, gain, phase):
    """Alignment of the engine model finds the receiver's whole delay and its gain."""
    result, measured = align_receiver(delay, gain, phase)
    assert abs(result.lag - delay) <= 0.5 + 1 / 8
    assert abs(abs(measured) / gain - 1) <= 0.02
    assert abs(np.angle(measured * np.exp(-1j * phase))) <= 0.02


def test_receiver_fractional_delay():
    """A receiver delay of 40.8 samples is found within 1/8 sample, as Alignment tolerances require."""
    result, _ = align_receiver(40.8, 1.3, -2.5)
    assert abs(result.delay_eighths / 8 - 40.8) <= 1 / 8


def test_switch_unsettled():
    """The switch delivers the branch it left until its settle time has passed."""
    switch = RfSwitch(settle_clocks=100)
    outputs = [np.full(2 * 200, float(b + 1)) for b in range(4)]
    switch.strobe(50, 2)
    routed = switch.route(np.arange(200), outputs)
    assert np.all(routed[:300] == 1) and np.all(routed[300:] == 3)
    noisy = RfSwitch(settle_clocks=100, unsettled="noise")
    noisy.strobe(0, 1)
    routed = noisy.route(np.arange(200), outputs)
    assert np.all(routed[200:] == 2) and np.std(routed[:200]) > 100


@pytest.mark.parametrize("branch", range(4))
def test_model_closed_loop(branch):
    """Ten adaptations of the model loop lower the ACLR by at least 20 dB on every branch's PA."""
    loop = ModelLoop(branch=branch)
    accepted = []
    first = None
    while len(accepted) < ADAPTATIONS and len(loop.slots) < ADAPTATIONS + 6:
        slot = loop.slot()
        first = first or slot.aclr
        name = engine.OUTCOME_NAMES[slot.outcome]
        print(f"branch {branch} slot {len(loop.slots)}: {name} {slot.stage}, before it {slot.aclr}, "
              f"delay {slot.delay_eighths / 8}, step {slot.step:.3g}", flush=True)
        if slot.outcome == engine.OUTCOME_OK:
            accepted.append(slot)
    final = loop.slot().aclr
    print(f"branch {branch}: {len(accepted)} adaptations, {first} to {final}, "
          f"gain {first.worst_db - final.worst_db:.1f} dB")
    assert len(accepted) == ADAPTATIONS
    assert first.worst_db - final.worst_db >= ACLR_GAIN_DB


@pytest.mark.parametrize("basis_count,capture_length", [(8, 2048), (12, 2048), (24, 1024), (40, 8192)])
def test_model_step_against_lstsq(basis_count, capture_length):
    """The check that the top-level tests apply holds on the model's own coefficient window."""
    loop = ModelLoop(basis_count=basis_count, capture_length=capture_length, lam=CHECK_LAMBDA)
    u = loop.dac()
    y = Receiver(delay=loop.receiver_delay, noise_rms=loop.noise_rms)(loop.amplifier(u.astype(complex)))
    x = loop.x[1000:1000 + capture_length]
    previous = identity_coefficients(basis_count)
    rebuilt = rebuild(x, y[1000:1000 + capture_length], loop.settings, engine.default_lags(), previous)
    assert rebuilt.result is not None and rebuilt.result.outcome == engine.OUTCOME_OK, \
        f"slot refused: {rebuilt.aligned.outcome}, {rebuilt.result and rebuilt.result.stage}"
    current = [fp32.from_cbits(rebuilt.workspace[engine.WS_COEF + t])
               for t in range(basis_count)]
    check = check_step(current, previous, rebuilt, loop.settings)
    print(f"{basis_count} terms, {capture_length} samples: {check}")
    assert check.model_error <= check.bound
    assert check.ratio <= 1.0
