"""Closed loop on the reference model and the lstsq reference"""

from dataclasses import dataclass, field, replace

import numpy as np

from model import dpd, engine, fp32
from tb.loop import Receiver, aclr, band_limited, loop_amplifiers, through_amplifier

CARRIER_RATE = 122.88e6
CHANNEL_BANDWIDTH = 98.28e6
CHANNEL_SPACING = 100e6
CARRIER_RMS = 6000
U = 2.0 ** -24

# Regularize the lstsq checks, because the memory terms of an oversampled carrier give kappa of
# 10^6 and more at lambda 0, where the bound of the Accuracy section no longer says anything
CHECK_LAMBDA = 2.0 ** -10

# Odd-order memory polynomial of four memory lags, the terms that follow the PA models
LOOP_BASIS = [(t % 4, 2 * (t // 4)) for t in range(12)]
LOOP_BASIS_COUNT = 12


def loop_basis(count):
    """Basis table of count terms: the odd-order polynomial, then the reset table's envelope terms."""
    table = LOOP_BASIS + [entry for entry in engine.default_basis()[4:] if entry not in LOOP_BASIS]
    return table[:count]


def identity_coefficients(count):
    return [(np.float32(1.0 if t == 0 else 0.0), np.float32(0.0)) for t in range(count)]


def lut_of(coefficients, basis, basis_count):
    entries, saturated = engine.build_luts(coefficients, basis, basis_count)
    return entries[..., 0] + 1j * entries[..., 1], saturated


def measure_aclr(dac, amplifier):
    return aclr(through_amplifier(dac, amplifier), CHANNEL_BANDWIDTH, CHANNEL_SPACING)


@dataclass
class ModelSlot:
    outcome: int
    stage: str
    aclr: object
    delay_eighths: int
    step: float
    probe: bool = False


@dataclass
class ModelLoop:
    """One branch of the loop with the DPD, PA, receiver and engine models."""
    branch: int = 0
    basis_count: int = LOOP_BASIS_COUNT
    capture_length: int = 2048
    lag_first: int = 8
    lag_blocks: int = 1
    receiver_delay: float = 16.375
    noise_rms: float = 4.0
    lam: float = 0.0
    seed: int = 5
    slots: list = field(default_factory=list)

    def __post_init__(self):
        rate = CARRIER_RATE * 6
        self.x = band_limited(1 << 16, CHANNEL_BANDWIDTH, CARRIER_RMS, rate, self.seed)
        self.amplifier = loop_amplifiers(4)[self.branch]
        self.settings = engine.Settings(basis=loop_basis(engine.MAX_BASIS), basis_count=self.basis_count,
                                        lag_first=self.lag_first, lag_blocks=self.lag_blocks, lam=self.lam)
        self.solver = engine.Solver(branches=1, max_basis=self.basis_count)
        for t, (re, im) in enumerate(identity_coefficients(self.basis_count)):
            self.solver.host_write(0, 0, t, 0, fp32.to_bits(re))
            self.solver.host_write(0, 0, t, 1, fp32.to_bits(im))
        self.rng = np.random.default_rng(self.seed + 1)
        self.lag = engine.HeldLag()

    def dac(self, count=40000):
        coefficients = self.solver.branches[0].coefficients(self.basis_count)
        lut, _ = lut_of(coefficients, self.settings.basis, self.basis_count)
        u, _ = dpd.actuate(self.x[:count], lut, engine.default_lags())
        return u

    def observe(self, y):
        """Observation as the capture holds it."""
        return y

    def slot(self):
        """Run one slot and commit or roll back as the sequencer would."""
        u = self.dac()
        before = measure_aclr(u, self.amplifier)
        receiver = Receiver(delay=self.receiver_delay, noise_rms=self.noise_rms, seed=len(self.slots))
        y = receiver(self.amplifier(u.astype(np.complex128)))
        start = int(self.rng.integers(100, len(u) - self.capture_length - 100))
        x = self.x[start:start + self.capture_length]
        y = self.observe(y[start:start + self.capture_length])

        # Take the held delay in clock W
        held_delay, probe = self.lag.copy()
        settings = replace(self.settings, held_delay=held_delay, probe=probe)
        lag_last = settings.lag_first + 16 * settings.lag_blocks - 1

        # Align, accumulate and solve
        aligned = engine.align(x, y, settings)
        if aligned.outcome != engine.OUTCOME_OK:
            self.lag.record(probe, aligned.outcome, aligned.delay_eighths, aligned.held, lag_last)
            self.slots.append(ModelSlot(aligned.outcome, "align", before, aligned.delay_eighths, 0.0, probe))
            return self.slots[-1]
        usable = engine.usable_count(self.capture_length, settings)
        e = engine.aligned_error(x, y, aligned, usable)
        accum = engine.accumulate(x[3:3 + usable], e, settings.basis, self.basis_count,
                                  engine.default_lags())
        workspace = dict(accum.words)
        result = self.solver.solve(0, settings, accum, workspace)
        if result.outcome == engine.OUTCOME_OK:
            self.solver.commit(0, settings, workspace)
        elif result.outcome == engine.OUTCOME_ERROR_GREW:
            self.solver.rollback_op(0)

        # Record the slot in the held delay
        solver_diverging = result.outcome == engine.OUTCOME_DIVERGING and not result.builder
        self.lag.record(probe, result.outcome, aligned.delay_eighths, aligned.held, lag_last, solver_diverging)
        self.slots.append(ModelSlot(result.outcome, result.stage, before, aligned.delay_eighths, result.step, probe))
        return self.slots[-1]


# Rebuild one slot from its capture
@dataclass
class Rebuilt:
    aligned: object
    accum: object
    phi: np.ndarray
    e: np.ndarray
    result: object
    workspace: dict


def rebuild(x, y, settings, lags, previous):
    """Alignment, sums and solve of a captured slot, with previous the coefficients it started from."""
    aligned = engine.align(x, y, settings, capture_length=len(x))
    if aligned.outcome != engine.OUTCOME_OK:
        return Rebuilt(aligned, None, None, None, None, {})
    usable = engine.usable_count(len(x), settings)
    e = engine.aligned_error(x, y, aligned, usable)
    stream = x[3:3 + usable]
    accum = engine.accumulate(stream, e, settings.basis, settings.basis_count, lags)
    phi_re, phi_im = engine.basis_terms(stream, settings.basis, settings.basis_count, lags)
    state = engine.BranchState()
    state.halves[0] = [fp32.cbits(value) for value in previous] + [0] * (engine.MAX_BASIS - len(previous))
    workspace = dict(accum.words)
    result = engine.solve(settings, accum.x_energy, accum.e_energy, accum.diag_log2, workspace, state)
    workspace.update(result.words)
    return Rebuilt(aligned, accum, phi_re + 1j * phi_im, e[3:], result, workspace)


def lstsq_reference(phi, e, lam, diag_log2):
    """delta_ref, the condition number of A and the bound of the Accuracy section."""
    basis_count = phi.shape[1]
    scales = 2.0 ** -np.array([level >> 1 for level in diag_log2[:basis_count]], dtype=np.float64)
    gram = phi.conj().T @ phi
    a = scales[:, None] * gram * scales[None, :] + lam * np.eye(basis_count)
    kappa = float(np.linalg.cond(a))
    if lam == 0:
        reference = np.linalg.lstsq(phi, e, rcond=None)[0]
    else:
        augmented = np.vstack([phi * scales[None, :], np.sqrt(lam) * np.eye(basis_count)])
        target = np.concatenate([e, np.zeros(basis_count)])
        reference = scales * np.linalg.lstsq(augmented, target, rcond=None)[0]
    bound = 4 * np.sqrt(basis_count) * U * kappa + 2.0 ** -20
    return reference, kappa, bound


@dataclass
class StepCheck:
    error: float
    bound: float
    allowance: float
    kappa: float
    model_error: float

    @property
    def ratio(self):
        return self.error / (self.bound + self.allowance)

    def __str__(self):
        return (f"step error {self.error:.3g} against bound {self.bound:.3g} plus rounding "
                f"{self.allowance:.3g} (ratio {self.ratio:.3f}), kappa {self.kappa:.3g}, "
                f"model step error {self.model_error:.3g}")


def check_step(current, previous, rebuilt, settings):
    """Compare the step read from the coefficient window with lstsq.

    The window holds c_out = beta * fl(c + fl(mu * delta)), so the step is
    recovered as (c_out / beta - c) / mu with beta taken from the model's own
    c_new and c_out. Both roundings of c are of the order u * |c|, which is
    large against a small step, so they are allowed for on top of the bound.
    """
    mu = float(np.float32(settings.mu))
    count = settings.basis_count
    current = np.array([complex(float(re), float(im)) for re, im in current[:count]])
    previous = np.array([complex(float(re), float(im)) for re, im in previous[:count]])
    delta_model = np.asarray(rebuilt.result.delta)
    c_new = previous + mu * delta_model
    c_out = np.array([complex(*map(float, fp32.from_cbits(rebuilt.workspace[engine.WS_COEF + t])))
                      for t in range(count)])
    beta = np.vdot(c_new, c_out) / np.vdot(c_new, c_new)
    step = (current / beta - previous) / mu
    reference, kappa, bound = lstsq_reference(rebuilt.phi, rebuilt.e, float(np.float32(settings.lam)),
                                              rebuilt.accum.diag_log2)
    norm = np.linalg.norm(reference)
    allowance = 8 * U * np.linalg.norm(c_new) / mu / norm
    error = np.linalg.norm(step - reference) / norm
    model_error = np.linalg.norm(delta_model - reference) / norm
    return StepCheck(error, bound, allowance, kappa, model_error)
