"""Adaptation engine"""

from dataclasses import dataclass, field

import numpy as np

from . import fp32

MAX_BASIS = 40
DPD_TERMS = 12
LANES = 32

WS_CORR = 820
WS_FORWARD = 860
WS_STEP = 900
WS_COEF = 940
WS_GAIN = 980

OUTCOME_OK = 0
OUTCOME_ILL_CONDITIONED = 1
OUTCOME_DIVERGING = 2
OUTCOME_ALIGN_WEAK = 3
OUTCOME_ALIGN_EDGE = 4
OUTCOME_ERROR_GREW = 5
OUTCOME_BAD_SETTINGS = 6
OUTCOME_NAMES = {0: "ok", 1: "ill-conditioned", 2: "diverging", 3: "align weak", 4: "align edge",
                 5: "error grew", 6: "bad settings"}

OP_SOLVE, OP_LOAD, OP_COMMIT, OP_ROLLBACK = range(4)

ENVELOPE_BEFORE = 3
ENVELOPE_AFTER = 4
ENVELOPE_DROP = 17

INTERPOLATION_TAPS = (
    (828, -3728, 18351, 22079, -6775, 2815, -1017, 215),
    (699, -3073, 13210, 26739, -6786, 2762, -1002, 219),
    (490, -2115, 8220, 30243, -5689, 2253, -818, 184),
    (243, -1036, 3727, 32304, -3411, 1305, -473, 109),
    (0, 0, 0, 32768, 0, 0, 0, 0),
    (-207, 861, -2781, 31615, 4381, -1515, 542, -128),
    (-352, 1462, -4538, 28959, 9461, -3041, 1074, -257),
    (-425, 1760, -5297, 25046, 14878, -4341, 1510, -363),
)


@dataclass
class Settings:
    """Engine settings as the register file holds them, FP32 fields as floats."""
    basis: list = field(default_factory=lambda: default_basis())
    basis_count: int = 24
    lag_first: int = 0
    lag_blocks: int = 4
    quality: int = 0x8000
    diag_floor: int = 16
    lam: float = 0.0
    mu: float = 0.5
    pivot: float = 2.0 ** -16
    step_limit: float = 0.0625
    error_ratio: float = 2.0
    gain: complex = 1.0 + 0j
    held_delay: int = None
    probe: bool = False


def default_basis():
    """Reset value of the basis table, (term, power) per entry."""
    return [(t, 0) if t < 4 else ((t - 4) % 12, 1 + (t - 4) // 12) for t in range(MAX_BASIS)]


def default_lags():
    """Reset lags of the DPD terms, (memory, envelope) per term."""
    return [(j % 4, (j % 4 + j // 4) % 4) for j in range(DPD_TERMS)]


def tri_index(basis_count, row, column):
    return row * basis_count - row * (row - 1) // 2 + column - row


def sum_count(basis_count):
    return basis_count * (basis_count + 1) // 2 + 2 * basis_count + 2


def pass_count(basis_count):
    return -(-sum_count(basis_count) // LANES)


def conj_dot(a_re, a_im, b_re, b_im):
    """Exact integer conj(a) * b summed over samples, as Python ints."""
    re = int(np.dot(a_re, b_re)) + int(np.dot(a_im, b_im))
    im = int(np.dot(a_re, b_im)) - int(np.dot(a_im, b_re))
    return re, im


# Generate the basis
def amplitude(x):
    magnitude = np.asarray(x.real, dtype=np.int64) ** 2 + np.asarray(x.imag, dtype=np.int64) ** 2
    root = np.floor(np.sqrt(magnitude.astype(np.float64))).astype(np.int64)
    root = np.where(root * root > magnitude, root - 1, root)
    root = np.where((root + 1) * (root + 1) <= magnitude, root + 1, root)
    return np.minimum(root, 32767)


def power_q17(a, power):
    p = np.full(a.shape, 131072, dtype=np.int64)
    for _ in range(power):
        p = (p * a + 16384) >> 15
    return p


def basis_terms(x, basis, basis_count, lags):
    """Integer basis samples phi_t(n) for the usable samples.

    x holds the reference from three samples before the first usable one, so
    x[n + 3] is x(n) of the first usable sample n = 0 of the pass.
    """
    x = np.asarray(x)
    x_re = np.asarray(x.real, dtype=np.int64)
    x_im = np.asarray(x.imag, dtype=np.int64)
    usable = len(x) - 3
    phi_re = np.zeros((usable, basis_count), dtype=np.int64)
    phi_im = np.zeros((usable, basis_count), dtype=np.int64)
    for t in range(basis_count):
        term, power = basis[t]
        if term >= DPD_TERMS:
            continue
        memory_lag, envelope_lag = lags[term]
        envelope = x[3 - envelope_lag:3 - envelope_lag + usable]
        p = power_q17(amplitude(envelope), power)
        start = 3 - memory_lag
        phi_re[:, t] = (x_re[start:start + usable] * p + 65536) >> 17
        phi_im[:, t] = (x_im[start:start + usable] * p + 65536) >> 17
    return phi_re, phi_im


@dataclass
class AccumResult:
    gram: dict
    corr: list
    gain_corr: list
    x_energy: int
    e_energy: int
    diag_log2: list
    words: dict
    passes: int
    peak_node: int = 0


def accumulate(x, e, basis, basis_count, lags):
    """Fixed-point sums of one slot and the workspace words they become.

    x and e are the streamed usable samples. The first three of every pass
    only fill the lag lines, so the sums run over the stream from its
    fourth sample on.
    """
    x = np.asarray(x)
    e = np.asarray(e)[3:]
    phi_re, phi_im = basis_terms(x, basis, basis_count, lags)

    # Find the peak node over every stream sample, the three lag-line fills included
    peak_node = int(amplitude(x).max()) >> 9
    x = x[3:]
    x_re = np.asarray(x.real, dtype=np.int64)
    x_im = np.asarray(x.imag, dtype=np.int64)
    e_re = np.asarray(e.real, dtype=np.int64)
    e_im = np.asarray(e.imag, dtype=np.int64)

    # Form the sums
    gram = {}
    for i in range(basis_count):
        for j in range(i, basis_count):
            gram[(i, j)] = conj_dot(phi_re[:, i], phi_im[:, i], phi_re[:, j], phi_im[:, j])
    corr = [conj_dot(phi_re[:, i], phi_im[:, i], e_re, e_im) for i in range(basis_count)]
    gain_corr = [conj_dot(x_re, x_im, phi_re[:, t], phi_im[:, t]) for t in range(basis_count)]
    x_energy = conj_dot(x_re, x_im, x_re, x_im)[0]
    e_energy = conj_dot(e_re, e_im, e_re, e_im)[0]
    diag_log2 = [max(gram[(i, i)][0].bit_length() - 1, 0) for i in range(basis_count)]

    # Convert the sums to workspace words
    words = {}
    for (i, j), value in gram.items():
        words[tri_index(basis_count, i, j)] = fp32.cbits(fp32.cfrom_int(*value))
    for i, value in enumerate(corr):
        words[WS_CORR + i] = fp32.cbits(fp32.cfrom_int(*value))
    for t, value in enumerate(gain_corr):
        words[WS_GAIN + t] = fp32.cbits(fp32.cfrom_int(*value))
    return AccumResult(gram, corr, gain_corr, x_energy, e_energy, diag_log2, words,
                       pass_count(basis_count), peak_node)


def accumulate_clocks(basis_count, usable):
    return pass_count(basis_count) * (usable + 40)


def workspace_addresses(basis_count):
    """Workspace address of every written sum, in the order of the sum index q."""
    gram = basis_count * (basis_count + 1) // 2
    return (list(range(gram)) + [WS_CORR + i for i in range(basis_count)]
            + [WS_GAIN + t for t in range(basis_count)])


def last_pass_write_clocks(basis_count):
    """Clocks of the last pass's write-out, two words per clock unless they share a bank."""
    addresses = workspace_addresses(basis_count)[LANES * (pass_count(basis_count) - 1):]
    clocks = 0
    for index in range(0, len(addresses), 2):
        pair = addresses[index:index + 2]
        clocks += 2 if len(pair) == 2 and pair[0] % 2 == pair[1] % 2 else 1
    return max(clocks, 1)


def accumulate_clocks_exact(basis_count, usable, delay):
    """Clocks from start to done with the first sample delay clocks after each request."""
    passes = pass_count(basis_count)
    return passes * (usable + delay) + last_pass_write_clocks(basis_count) + 37


# Align the observation
def _shift_round(value, shift):
    return (value + ((1 << shift) >> 1)) >> shift


def _round_even_scaled(value, shift):
    """round_even(value * 2^shift) for a float32 value, exactly."""
    numerator, denominator = float(value).as_integer_ratio()
    if shift >= 0:
        numerator <<= shift
    else:
        denominator <<= -shift
    quotient, remainder = divmod(numerator, denominator)
    if 2 * remainder > denominator or (2 * remainder == denominator and quotient & 1):
        quotient += 1
    return quotient


@dataclass
class AlignResult:
    outcome: int
    lag: int = 0
    phase: int = 0
    delay_eighths: int = 0
    inv_gain: tuple = (np.float32(0), np.float32(0))
    gi: int = 0
    gq: int = 0
    shift: int = 0
    correlation: complex = 0j
    x_energy: int = 0
    envelope_lag: int = 0
    ambiguous: bool = False
    held: bool = False


def usable_count(capture_length, settings):
    last = settings.lag_first + 16 * settings.lag_blocks - 1
    return capture_length - last - 8


def interpolate(y, start, count, phase):
    """yf_p(n) for n = start .. start + count - 1 of an integer complex capture."""
    taps = INTERPOLATION_TAPS[phase]
    y_re = np.asarray(y.real, dtype=np.int64)
    y_im = np.asarray(y.imag, dtype=np.int64)
    acc_re = np.zeros(count, dtype=np.int64)
    acc_im = np.zeros(count, dtype=np.int64)
    for k in range(-3, 5):
        acc_re += taps[k + 3] * y_re[start + k:start + k + count]
        acc_im += taps[k + 3] * y_im[start + k:start + k + count]
    return (acc_re + 16384) >> 15, (acc_im + 16384) >> 15


def envelope(z, start, count):
    """Amplitude smoothed over eight samples, (sum of a(n + k), k = -3 .. 4) >> 3, for n = start .. start + count - 1."""
    a = amplitude(np.asarray(z)[start - ENVELOPE_BEFORE:start + count + ENVELOPE_AFTER])
    sums = np.convolve(a, np.ones(ENVELOPE_BEFORE + ENVELOPE_AFTER + 1, dtype=np.int64), mode="valid")
    return sums >> 3


def _magnitude(value):
    return (value[0] >> 20) ** 2 + (value[1] >> 20) ** 2


def align(x, y, settings, capture_length=None):
    """Integer lag, fractional phase and inverse gain of one capture."""
    x = np.asarray(x)
    y = np.asarray(y)
    capture_length = len(x) if capture_length is None else capture_length
    if not 1 <= settings.lag_blocks <= 8:
        return AlignResult(OUTCOME_BAD_SETTINGS)
    usable = usable_count(capture_length, settings)
    if usable < 512 or not 1 <= settings.basis_count <= MAX_BASIS:
        return AlignResult(OUTCOME_BAD_SETTINGS)
    window = min(2048, usable)
    first = settings.lag_first
    last = first + 16 * settings.lag_blocks - 1
    x_re = np.asarray(x.real[3:3 + window], dtype=np.int64)
    x_im = np.asarray(x.imag[3:3 + window], dtype=np.int64)
    y_re = np.asarray(y.real, dtype=np.int64)
    y_im = np.asarray(y.imag, dtype=np.int64)

    # Search the envelope lag
    x_envelope = envelope(x, 3, window)
    y_envelope = envelope(y, 3 + first, window + last - first)
    envelope_lag, best = first, -1
    for lag in range(first, last + 1):
        value = int(np.dot(x_envelope, y_envelope[lag - first:lag - first + window])) >> ENVELOPE_DROP
        if value > best:
            envelope_lag, best = lag, value

    # Take the lag nearest a held delay in place of the envelope lag
    held = settings.held_delay is not None
    if held:
        centre = (settings.held_delay + 4) >> 3
        if not first < centre < last:
            return AlignResult(OUTCOME_ALIGN_EDGE, lag=centre, envelope_lag=envelope_lag, held=True)
    elif envelope_lag in (first, last):
        return AlignResult(OUTCOME_ALIGN_EDGE, lag=envelope_lag, envelope_lag=envelope_lag)
    else:
        centre = envelope_lag

    # Search the integer lag next to the envelope lag, or take the held one
    base = max(first, min(centre - 7, last - 15))
    walked = range(max(base, centre - 7), min(base + 16, centre + 8))
    magnitudes = {lag: _magnitude(conj_dot(x_re, x_im, y_re[3 + lag:3 + lag + window],
                                           y_im[3 + lag:3 + lag + window])) for lag in walked}
    best_lag, best = centre, magnitudes[centre]
    if not held:
        best_lag, best = centre - 1, -1
        for lag in range(centre - 1, centre + 2):
            if magnitudes[lag] > best:
                best_lag, best = lag, magnitudes[lag]
    if best_lag in (first, last):
        return AlignResult(OUTCOME_ALIGN_EDGE, lag=best_lag, envelope_lag=envelope_lag, held=held)

    # Look for a side peak within five lags of D*
    ambiguous = False
    for lag in [best_lag + offset for offset in (-5, -4, -3, -2, -1, 1, 2, 3, 4, 5)]:
        if lag - 1 in magnitudes and lag + 1 in magnitudes:
            peak = magnitudes[lag - 1] < magnitudes[lag] >= magnitudes[lag + 1]
            ambiguous |= peak and 8 * magnitudes[lag] >= 7 * best
    ambiguous &= not held

    # Search the fractional phase
    correlations = []
    for phase in range(8):
        f_re, f_im = interpolate(y, 3 + best_lag, window, phase)
        correlations.append(conj_dot(x_re, x_im, f_re, f_im))
    magnitudes = [_magnitude(value) for value in correlations]
    phase = magnitudes.index(max(magnitudes))
    x_energy = conj_dot(x_re, x_im, x_re, x_im)[0]
    window_y_re = y_re[3 + best_lag:3 + best_lag + window]
    window_y_im = y_im[3 + best_lag:3 + best_lag + window]
    y_energy = conj_dot(window_y_re, window_y_im, window_y_re, window_y_im)[0]
    result = AlignResult(OUTCOME_OK, lag=best_lag, phase=phase, envelope_lag=envelope_lag,
                         delay_eighths=(8 * best_lag + phase - 4) & 0xFFF,
                         correlation=complex(*correlations[phase]), x_energy=x_energy, held=held)

    # Check the peak quality
    if magnitudes[phase] * 65536 < settings.quality * (x_energy >> 20) * (y_energy >> 20):
        result.outcome = OUTCOME_ALIGN_WEAK
        return result

    # Refuse a side peak, or a delay more than one sample from the envelope lag or half a sample from the held one
    if held:
        far = abs(8 * best_lag + phase - 4 - settings.held_delay) > 4
    else:
        far = abs(8 * best_lag + phase - 4 - 8 * envelope_lag) > 8
    if ambiguous or far:
        result.outcome = OUTCOME_ALIGN_WEAK
        result.ambiguous = True
        return result

    # Form the inverse gain without a divide
    cr, ci = fp32.cfrom_int(*correlations[phase])
    m = fp32.add(fp32.mul(cr, cr), fp32.mul(ci, ci))
    if float(m) == 0.0:
        result.outcome = OUTCOME_ALIGN_WEAK
        return result
    f = fp32.mul(fp32.from_int(x_energy), fp32.recip(m))
    g = (fp32.mul(cr, f), fp32.neg(fp32.mul(ci, f)))
    result.inv_gain = g
    # Refuse a zero or infinite inverse gain as weak, because it has no exponent E
    larger = max(abs(float(g[0])), abs(float(g[1])))
    if larger == 0.0 or not np.isfinite(larger):
        result.outcome = OUTCOME_ALIGN_WEAK
        return result
    exponent = (fp32.to_bits(np.float32(larger)) >> 23 & 0xFF) - 127
    shift = 16 - exponent
    result.shift = shift
    if not 0 <= shift <= 63:
        result.outcome = OUTCOME_ALIGN_WEAK
        return result
    result.gi = int(np.clip(_round_even_scaled(g[0], shift), -131072, 131071))
    result.gq = int(np.clip(_round_even_scaled(g[1], shift), -131072, 131071))
    return result


def aligned_error(x, y, result, usable):
    """Aligned error e(n) for the usable samples n = 3 .. 3 + usable - 1."""
    f_re, f_im = interpolate(np.asarray(y), 3 + result.lag, usable, result.phase)
    t_re = f_re * result.gi - f_im * result.gq
    t_im = f_re * result.gq + f_im * result.gi
    ya_re = np.clip(_shift_round(t_re, result.shift), -131072, 131071)
    ya_im = np.clip(_shift_round(t_im, result.shift), -131072, 131071)
    x = np.asarray(x)[3:3 + usable]
    e_re = np.clip(np.asarray(x.real, dtype=np.int64) - ya_re, -131072, 131071)
    e_im = np.clip(np.asarray(x.imag, dtype=np.int64) - ya_im, -131072, 131071)
    return e_re + 1j * e_im


# Keep the held delay of a branch
@dataclass
class HeldLag:
    """ENG_BR_LAG of one branch, with the write that blocks the record of the running slot."""
    eighths: int = 0
    valid: bool = False
    probe: bool = False
    probed: bool = False
    written: bool = False

    @property
    def word(self):
        return self.eighths | self.valid << 16 | self.probe << 17 | self.probed << 18

    def write(self, data, strobe=0xF):
        """Write of ENG_BR_LAG, from its strobed bytes."""
        if not strobe & 0xF:
            return
        if strobe & 1:
            self.eighths = self.eighths & 0xF00 | data & 0xFF
        if strobe & 2:
            self.eighths = self.eighths & 0xFF | data & 0xF00
        if strobe & 4:
            self.valid = bool(data >> 16 & 1)
        elif self.probe:
            self.valid = False
        self.probe = self.probed = False
        self.written = True

    def clear(self, strobe=0xF):
        """Write of ENG_LAG."""
        if strobe & 0xF:
            self.valid = self.probe = self.probed = False
            self.written = True

    def copy(self):
        """Held delay and PROBE that a slot takes in clock W."""
        self.written = False
        return (self.eighths if self.valid else None), self.probe

    def record(self, probe, outcome, delay_eighths, held, lag_last, solver_diverging=False):
        """Record of an adaptation slot that reached clock W and took PROBE as probe."""
        if self.written:
            return
        if probe:
            if outcome == OUTCOME_OK:
                self.eighths, self.probed = delay_eighths, True
            else:
                self.valid = False
            self.probe = False
        elif not self.valid and not held and outcome == OUTCOME_OK:
            self.eighths, self.valid = delay_eighths, True
        elif (not self.valid and not held and solver_diverging and delay_eighths & 7 == 3
              and (delay_eighths >> 3) + 1 < lag_last):
            self.eighths, self.valid, self.probe = delay_eighths + 1, True, True


# Keep the coefficient store
@dataclass
class BranchState:
    halves: list = field(default_factory=lambda: [[None] * MAX_BASIS, [None] * MAX_BASIS])
    current: int = 0
    valid: bool = False
    previous_valid: bool = False
    compare_pending: bool = False
    error_ref: int = 0
    fits: list = field(default_factory=lambda: [63, 63])
    helds: list = field(default_factory=lambda: [[64] * DPD_TERMS, [64] * DPD_TERMS])
    last_step: float = 0.0

    def coefficients(self, count):
        return [fp32.from_cbits(self.halves[self.current][t] or 0) for t in range(count)]

    @property
    def fit(self):
        """F_b, the fit node of the current coefficients."""
        return self.fits[self.current]

    @property
    def held(self):
        """H_b, the held nodes of the current coefficients, one for each LUT."""
        return self.helds[self.current]

    @property
    def limit(self):
        """Node limit of the current coefficients."""
        return limit_of_fit(self.fit)


@dataclass
class SolveResult:
    outcome: int
    normalized_error: int = 0
    words: dict = field(default_factory=dict)
    stage: str = ""
    step: float = 0.0
    delta: list = field(default_factory=list)
    builder: bool = False


class Solver:
    """Solver operations and the coefficient store of every branch."""

    def __init__(self, branches=4, max_basis=24):
        self.branches = [BranchState() for _ in range(branches)]
        self.max_basis = max_basis
        self.normalized_error = 0
        self.last = None
        self.loaded = None

    # Serve the host window and strobes
    def host_write(self, branch, half, term, part, word, engine_own=False):
        """Returns True when the write is refused."""
        if branch >= len(self.branches) or half == 1 or engine_own:
            return True
        state = self.branches[branch]
        if term in NODE_TERMS:
            index = 2 * (term - NODE_TERMS[0]) + part
            if index == 0:
                state.fits[state.current] = word & 0x3F
            else:
                helds = list(state.helds[state.current])
                for slot in range(4):
                    helds[4 * (index - 1) + slot] = min((word >> (8 * slot)) & 0x7F, 64)
                state.helds[state.current] = helds
            return False
        if term >= self.max_basis:
            return True
        old = state.halves[state.current][term] or 0
        shift = 32 * part
        state.halves[state.current][term] = (old & ~(0xFFFFFFFF << shift)) | ((word & 0xFFFFFFFF) << shift)
        state.fits[state.current] = 63
        state.helds[state.current] = [64] * DPD_TERMS
        state.valid = True
        state.previous_valid = False
        state.compare_pending = False
        return False

    def host_read(self, branch, half, term, part):
        if branch >= len(self.branches):
            return True, 0
        state = self.branches[branch]
        if term in NODE_TERMS:
            index = 2 * (term - NODE_TERMS[0]) + part
            if index == 0:
                return False, state.fits[state.current ^ half]
            helds = state.helds[state.current ^ half]
            return False, sum(helds[4 * (index - 1) + slot] << (8 * slot) for slot in range(4))
        if term >= self.max_basis:
            return True, 0
        word = state.halves[state.current ^ half][term]
        return False, None if word is None else (word >> (32 * part)) & 0xFFFFFFFF

    def rollback(self, branch):
        # Keep eps_ref. The specification names no value for it after a rollback, and
        # the comparison that would use it is no longer pending.
        state = self.branches[branch]
        if state.previous_valid:
            state.current ^= 1
            state.previous_valid = False
            state.compare_pending = False
        else:
            state.valid = False

    def swap(self, branch):
        state = self.branches[branch]
        state.valid = False
        state.previous_valid = False
        state.compare_pending = False

    # Run the operations
    def load(self, branch, workspace):
        # Copy all 40 terms, because the store names no basis count for a load
        state = self.branches[branch]
        for t in range(MAX_BASIS):
            workspace[WS_COEF + t] = state.halves[state.current][t]
        self.last = None
        self.loaded = branch
        return OUTCOME_OK

    def commit(self, branch, settings, workspace, fit=63, held=None):
        """Commit after an accepted solve of the same branch, otherwise a software build's commit.

        Terms from B to 39 are written with zero and the others from the
        workspace, where the accepted solve left c_out. fit is the slot's
        commit_fit, min(K + 1, 63), and held the held nodes H of the build,
        both kept with the new half. A software build's commit keeps only
        its held node.
        """
        # A BR_CMD.ROLLBACK strobe between the solve and the commit is taken not to void
        # the commit, because only OP_ROLLBACK and cancel are named for that.
        if self.last is None or self.last[0] != branch:
            if self.loaded == branch:
                state = self.branches[branch]
                state.helds[state.current] = list(held or [64] * DPD_TERMS)
                state.previous_valid = False
                state.compare_pending = False
            self.last = None
            self.loaded = None
            return OUTCOME_OK
        state = self.branches[branch]
        other = state.current ^ 1
        for t in range(MAX_BASIS):
            state.halves[other][t] = workspace.get(WS_COEF + t, 0) if t < settings.basis_count else 0
        state.fits[other] = fit
        state.helds[other] = list(held or [64] * DPD_TERMS)
        state.current = other
        state.previous_valid = state.valid
        state.valid = True
        state.compare_pending = True
        state.error_ref = self.last[1]
        self.last = None
        self.loaded = None
        return OUTCOME_OK

    def rollback_op(self, branch):
        self.rollback(branch)
        self.last = None
        self.loaded = None
        return OUTCOME_OK

    def cancel(self):
        self.last = None
        self.loaded = None

    def solve(self, branch, settings, accum, workspace):
        """OP_SOLVE on the workspace words and the accumulator result.

        workspace maps addresses to cfp32_t words and receives the words the
        solver writes. accum gives x_energy, e_energy and diag_log2.
        """
        self.last = None
        self.loaded = None
        result = solve(settings, accum.x_energy, accum.e_energy, accum.diag_log2, workspace,
                       self.branches[branch])
        self.normalized_error = result.normalized_error
        workspace.update(result.words)
        if result.outcome == OUTCOME_OK:
            self.last = (branch, result.normalized_error)
        return result


def _register(value):
    return fp32.from_bits(fp32.to_bits(np.float32(value)))


def _ws_pair(workspace, address):
    return fp32.from_cbits(workspace.get(address, 0))


def solve(settings, x_energy, e_energy, diag_log2, workspace, state):
    """Checks, scaled Cholesky solve, update, step limit and gain hold."""
    basis_count = settings.basis_count
    words = {}

    # Refuse a zero reference energy
    if x_energy == 0:
        return SolveResult(OUTCOME_ILL_CONDITIONED, 0, stage="zero reference energy")

    # Compare the normalized error
    ex = fp32.from_int(x_energy)
    eps = fp32.mul(fp32.from_int(e_energy), fp32.recip(ex))
    eps_bits = fp32.to_bits(eps)
    if state.compare_pending:
        limit = fp32.mul(_register(settings.error_ratio), fp32.from_bits(state.error_ref))
        if float(eps) > float(limit):
            return SolveResult(OUTCOME_ERROR_GREW, eps_bits, stage="error grew")
        state.compare_pending = False

    # Check the diagonal floor
    for i in range(basis_count):
        diagonal = _ws_pair(workspace, tri_index(basis_count, i, i))
        if diag_log2[i] < settings.diag_floor or float(diagonal[0]) == 0.0:
            return SolveResult(OUTCOME_ILL_CONDITIONED, eps_bits, stage=f"diagonal floor, term {i}")

    # Scale and convert the system
    k = [level >> 1 for level in diag_log2[:basis_count]]
    lam = _register(settings.lam)
    a_re = np.zeros((basis_count, basis_count), dtype=np.float32)
    a_im = np.zeros((basis_count, basis_count), dtype=np.float32)
    for i in range(basis_count):
        for j in range(i, basis_count):
            re, im = _ws_pair(workspace, tri_index(basis_count, i, j))
            a_re[i, j] = fp32.scale(re, k[i] + k[j])
            a_im[i, j] = fp32.scale(im, k[i] + k[j])
        a_re[i, i] = fp32.add(a_re[i, i], lam)
        a_im[i, i] = 0.0
    b = [tuple(fp32.scale(part, k[i]) for part in _ws_pair(workspace, WS_CORR + i))
         for i in range(basis_count)]

    # Factor row by row, the columns to the right of the pivot as one vector
    pivot = _register(settings.pivot)
    u_re = a_re.copy()
    u_im = a_im.copy()
    w = np.zeros(basis_count, dtype=np.float32)
    for j in range(basis_count):
        a0 = a_re[j, j]
        d = a0
        for kk in range(j):
            d = fp32.sub(d, fp32.add(fp32.mul(u_re[kk, j], u_re[kk, j]), fp32.mul(u_im[kk, j], u_im[kk, j])))
        d = np.float32(d)
        if not (d > 0 and np.isfinite(d) and d >= fp32.mul(pivot, a0)):
            return SolveResult(OUTCOME_ILL_CONDITIONED, eps_bits, words, stage=f"pivot {j}")
        w[j] = fp32.rsqrt(d)
        if j + 1 < basis_count:
            s = (a_re[j, j + 1:].copy(), a_im[j, j + 1:].copy())
            for kk in range(j):
                product = fp32.cconj_mul((u_re[kk, j], u_im[kk, j]), (u_re[kk, j + 1:], u_im[kk, j + 1:]))
                s = fp32.csub(s, product)
            u_re[j, j + 1:], u_im[j, j + 1:] = fp32.cscale(s, w[j])
        for i in range(j + 1, basis_count):
            words[tri_index(basis_count, j, i)] = fp32.cbits((u_re[j, i], u_im[j, i]))
        # Store w with a zero imaginary part. The specification does not say what the
        # imaginary part of this word holds, and +0 is the reading taken here.
        words[tri_index(basis_count, j, j)] = fp32.cbits((w[j], np.float32(0)))

    # Solve forward
    z = []
    for i in range(basis_count):
        s = b[i]
        for kk in range(i):
            s = fp32.csub(s, fp32.cconj_mul((u_re[kk, i], u_im[kk, i]), z[kk]))
        z.append(fp32.cscale(s, w[i]))
        words[WS_FORWARD + i] = fp32.cbits(z[i])

    # Solve backward
    scaled = [None] * basis_count
    for i in range(basis_count - 1, -1, -1):
        s = z[i]
        for kk in range(basis_count - 1, i, -1):
            s = fp32.csub(s, fp32.cmul((u_re[i, kk], u_im[i, kk]), scaled[kk]))
        scaled[i] = fp32.cscale(s, w[i])
    delta = [tuple(fp32.scale(part, k[i]) for part in scaled[i]) for i in range(basis_count)]
    for i in range(basis_count):
        words[WS_STEP + i] = fp32.cbits(scaled[i])

    # Apply the damped update and the step limit, the step's energy relative to the reference
    mu = _register(settings.mu)
    coefficients = state.coefficients(basis_count)
    n2 = np.float32(0)
    updated = []
    for t in range(basis_count):
        n2 = fp32.add(n2, fp32.add(fp32.mul(scaled[t][0], scaled[t][0]), fp32.mul(scaled[t][1], scaled[t][1])))
        updated.append((fp32.add(coefficients[t][0], fp32.mul(mu, delta[t][0])),
                        fp32.add(coefficients[t][1], fp32.mul(mu, delta[t][1]))))
    step = fp32.mul(fp32.mul(fp32.mul(mu, mu), n2), fp32.recip(ex))
    result = SolveResult(OUTCOME_OK, eps_bits, words, step=float(step),
                         delta=[fp32.to_complex(value) for value in delta])
    within_limit = float(step) <= float(_register(settings.step_limit))
    within_probe = not settings.probe or float(step) <= float(fp32.scale(np.float32(state.last_step), 2))
    finite = all(fp32.cfinite(value) for value in delta + updated)
    state.last_step = float(step)
    if not (within_limit and within_probe and finite):
        result.outcome = OUTCOME_DIVERGING
        result.stage = "probe step" if within_limit and finite else "step limit"
        return result

    # Hold the linear gain
    h = [_ws_pair(workspace, WS_GAIN + t) for t in range(basis_count)]
    total = (np.float32(0), np.float32(0))
    for t in range(basis_count):
        total = fp32.cadd(total, fp32.cmul(updated[t], h[t]))
    m = fp32.add(fp32.mul(total[0], total[0]), fp32.mul(total[1], total[1]))
    if float(m) == 0.0 or not fp32.finite(m):
        result.outcome = OUTCOME_DIVERGING
        result.stage = "gain hold"
        return result
    f = fp32.mul(ex, fp32.recip(m))
    v = (fp32.mul(total[0], f), fp32.neg(fp32.mul(total[1], f)))
    target = (_register(settings.gain.real), _register(settings.gain.imag))
    beta = fp32.cmul(target, v)
    if not fp32.cfinite(beta):
        result.outcome = OUTCOME_DIVERGING
        result.stage = "gain hold"
        return result
    # Write c_out without a finite check. Only m and beta are checked, so an
    # overflowing c_out reaches the builder, which reports it as saturated.
    for t in range(basis_count):
        words[WS_COEF + t] = fp32.cbits(fp32.cmul(beta, updated[t]))
    return result


def solve_clocks_bound(basis_count):
    return 6000 if basis_count <= 24 else 18000


# Build the LUTs

# Keep the polynomial 12 nodes above the fit node. A capture rarely holds the largest peaks of the
# signal, and a gain held flat just above the fit node costs ACLR on them.
NODE_MARGIN = 12

# Terms of the coefficient window that hold the node words
NODE_TERMS = (62, 63)

ENTRY_MAX = 131071
ENTRY_MIN = -131072
CLAMP_SCALE = np.float32(131071 / 65536)


def fit_node(op, peak_node, stored_fit):
    """Fit node F of a build that follows op, from the slot's K or the branch's stored F_b."""
    return min(peak_node + 1, 63) if op == OP_SOLVE else stored_fit


def limit_of_fit(fit):
    """Node limit L, above which every LUT holds its entry of node L."""
    return min(fit + NODE_MARGIN, 63)


def node_limit(op, peak_node, stored_fit):
    """Node limit L of a build that follows op."""
    return limit_of_fit(fit_node(op, peak_node, stored_fit))


@dataclass
class LutBuild:
    entries: np.ndarray
    outcome: int
    clamped: int
    limit: int
    fit: int
    held: list = field(default_factory=lambda: [64] * DPD_TERMS)


def _entry(acc):
    """Entry parts of one sum, and whether the entry was clamped or is invalid."""
    rounded = []
    for value in acc:
        if np.isnan(value) or abs(float(value)) >= 2.0 ** 126:
            return (0, 0), False, True
        rounded.append(_round_even_scaled(value, 16))
    if all(ENTRY_MIN <= part <= ENTRY_MAX for part in rounded):
        return tuple(rounded), False, False

    # Scale both parts by one factor to keep the phase
    m = max(abs(acc[0]), abs(acc[1]))
    f = fp32.mul(CLAMP_SCALE, fp32.recip(np.float32(m)))
    parts = tuple(min(max(_round_even_scaled(fp32.mul(value, f), 16), -ENTRY_MAX), ENTRY_MAX) for value in acc)
    return parts, True, False


def build_table(coefficients, basis, basis_count, fit=63, limit=None, held_in=None):
    """LUT entries (term, node, part), outcome, clamped count and held nodes of a build.

    Nodes above the node limit, min(F + NODE_MARGIN, 63) unless given,
    repeat the entry of the limit node. A clamped entry of LUT j refuses the
    build only at or below the fit node F and below held_in[j], the held
    node H_b[j] of the table in service. The build's own held node of a LUT
    is where its run of clamped entries up to node 63 starts, or the limit
    plus one.
    """
    held_in = [64] * DPD_TERMS if held_in is None else held_in
    limit = limit_of_fit(fit) if limit is None else limit
    entries = np.zeros((DPD_TERMS, 64, 2), dtype=np.int64)
    outcome = OUTCOME_OK
    clamped = 0
    clamps = np.zeros((DPD_TERMS, 64), dtype=bool)
    for node in range(64):
        alpha = np.float32(min(node, limit) / 64)
        powers = [np.float32(1.0)]
        for _ in range(7):
            powers.append(fp32.mul(powers[-1], alpha))
        for term in range(DPD_TERMS):
            acc = (np.float32(0), np.float32(0))
            for t in range(basis_count):
                if basis[t][0] == term:
                    c = coefficients[t]
                    acc = (fp32.add(acc[0], fp32.mul(c[0], powers[basis[t][1]])),
                           fp32.add(acc[1], fp32.mul(c[1], powers[basis[t][1]])))
            entries[term, node], was_clamped, invalid = _entry(acc)
            clamped += was_clamped
            clamps[term, node] = was_clamped
            if invalid or (was_clamped and node <= fit and node < held_in[term]):
                outcome = OUTCOME_DIVERGING
    held = []
    for term in range(DPD_TERMS):
        start = 64
        while start > 0 and clamps[term, start - 1]:
            start -= 1
        held.append(start if start < 64 else limit + 1)
    return LutBuild(entries, outcome, clamped, limit, fit, held)


def build_luts(coefficients, basis, basis_count, limit=63, fit=None):
    """LUT entries and whether the build refuses, with the hold above limit and F = fit or limit."""
    build = build_table(coefficients, basis, basis_count, limit if fit is None else fit, limit)
    return build.entries, build.outcome != OUTCOME_OK
