"""Solver smoke test with identity-like and random solves against numpy, refusals and the store."""

import math
from decimal import Decimal, ROUND_HALF_UP, getcontext
from fractions import Fraction
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

MAX_BASIS = 40
BUILD_BASIS = 24
WS_CORR = 820
WS_FORWARD = 860
WS_STEP = 900
WS_COEF = 940
WS_GAIN = 980
OUTCOMES = {0: "ok", 1: "ill-conditioned", 2: "diverging", 5: "error grew"}
OP_SOLVE, OP_LOAD, OP_COMMIT, OP_ROLLBACK = range(4)
TIMEOUT = 40000

# First sequencer state of each phase of a solve
PHASES = {2: "Cholesky", 7: "substitutions", 13: "update and gain hold"}


# FP32 bit patterns
def bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def value(word):
    return float(np.array(word & 0xFFFFFFFF, dtype=np.uint32).view(np.float32))


def cbits(z):
    return bits(z.real) | (bits(z.imag) << 32)


def cvalue(word):
    return complex(value(word), value(word >> 32))


def fp32_of_int(number):
    """Round an integer once to FP32, nearest even."""
    if number == 0:
        return 0.0
    sign = -1 if number < 0 else 1
    magnitude = abs(number)
    shift = magnitude.bit_length() - 24
    if shift > 0:
        mant, rest = magnitude >> shift, magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and mant & 1):
            mant += 1
        magnitude = mant << shift
    return sign * float(magnitude)


# Struct packing, most significant field first
def pack(fields):
    word = 0
    for width, field in fields:
        word = (word << width) | (int(field) & ((1 << width) - 1))
    return word


def pack_start(op=OP_SOLVE, branch=0, start=1, cancel=0):
    return pack([(1, start), (2, op), (1, cancel), (2, branch), (1, 0), (13, 4096)])


def pack_settings(basis_count, lam=0.0, mu=0.5, pivot=2.0 ** -16, step_limit=0.25,
                  error_ratio=2.0, gain=1.0 + 0j, diag_floor=16):
    fields = []
    for term in reversed(range(MAX_BASIS)):
        fields.append((7, ((term % 12) << 3) | (term // 12)))
    fields += [(6, basis_count), (8, 0), (4, 4), (16, 0x8000), (6, diag_floor),
               (32, bits(lam)), (32, bits(mu)), (32, bits(pivot)), (32, bits(step_limit)),
               (32, bits(error_ratio)), (32, bits(gain.imag)), (32, bits(gain.real))]
    return pack(fields)


def pack_accum(x_energy, e_energy, diag_log2):
    fields = [(50, x_energy), (50, e_energy)]
    for term in reversed(range(MAX_BASIS)):
        fields.append((6, diag_log2[term] if term < len(diag_log2) else 0))
    return pack(fields)


def unpack_state(word, branch):
    state = (word >> (36 * branch)) & ((1 << 36) - 1)
    return {"valid": state >> 35 & 1, "prev": state >> 34 & 1, "pending": state >> 33 & 1,
            "cur": state >> 32 & 1, "eps_ref": value(state)}


def tri_index(basis, row, column):
    return row * basis - row * (row - 1) // 2 + column - row


# Normal equations from integer basis samples, as the accumulator forms them
def normal_equations(phi, error, x):
    basis = phi.shape[1]
    columns = [[complex(int(v.real), int(v.imag)) for v in phi[:, t]] for t in range(basis)]
    err = [complex(int(v.real), int(v.imag)) for v in error]
    ref = [complex(int(v.real), int(v.imag)) for v in x]

    def dot(a, b):
        re = sum(int(p.real) * int(q.real) + int(p.imag) * int(q.imag) for p, q in zip(a, b))
        im = sum(int(p.real) * int(q.imag) - int(p.imag) * int(q.real) for p, q in zip(a, b))
        return re, im

    gram = {}
    for i in range(basis):
        for j in range(i, basis):
            gram[i, j] = dot(columns[i], columns[j])
    corr = [dot(columns[i], err) for i in range(basis)]
    gain = [dot(ref, columns[t]) for t in range(basis)]
    x_energy = dot(ref, ref)[0]
    e_energy = dot(err, err)[0]
    diag_log2 = [max(gram[i, i][0].bit_length() - 1, 0) for i in range(basis)]
    return gram, corr, gain, x_energy, e_energy, diag_log2


# Bit-true model of the solve, written from the specification
TINY = 2.0 ** -126
NAN = np.float32(np.nan)


def flushed(x):
    x = np.float32(x)
    if np.isnan(x):
        return NAN
    if x != 0 and abs(x) < TINY:
        return np.float32(math.copysign(0.0, x))
    return x


def fmul(a, b):
    with np.errstate(all="ignore"):
        return flushed(flushed(a) * flushed(b))


def fadd(a, b):
    with np.errstate(all="ignore"):
        return flushed(flushed(a) + flushed(b))


def fsub(a, b):
    with np.errstate(all="ignore"):
        return flushed(flushed(a) - flushed(b))


def scale(x, k):
    x = np.float32(x)
    if np.isnan(x) or np.isinf(x):
        return x
    if x == 0 or abs(x) < TINY:
        return np.float32(math.copysign(0.0, x))
    r = math.ldexp(float(x), -k)
    return np.float32(math.copysign(0.0, r)) if abs(r) < TINY else np.float32(r)


def cmul(a, b):
    return (fsub(fmul(a[0], b[0]), fmul(a[1], b[1])), fadd(fmul(a[0], b[1]), fmul(a[1], b[0])))


def cconj_mul(a, b):
    return (fadd(fmul(a[0], b[0]), fmul(a[1], b[1])), fsub(fmul(a[0], b[1]), fmul(a[1], b[0])))


def csub(a, b):
    return (fsub(a[0], b[0]), fsub(a[1], b[1]))


def cadd(a, b):
    return (fadd(a[0], b[0]), fadd(a[1], b[1]))


def seed(value):
    return np.float32(value / 4096)


def recip_seed(index):
    exact = Fraction(4096) / (1 + Fraction(2 * index + 1, 256))
    floor = exact.numerator // exact.denominator
    return floor + 1 if exact - floor >= Fraction(1, 2) else floor


def rsqrt_seed(index):
    getcontext().prec = 60
    c = Decimal((1 + (index >> 6)) * (128 + 2 * (index & 63) + 1)) / Decimal(128)
    return int((Decimal(4096) / c.sqrt()).to_integral_value(rounding=ROUND_HALF_UP))


def fields(x):
    word = bits(x)
    return (word >> 23) & 255, word & 0x7FFFFF


def recip(a):
    exponent, fraction = fields(a)
    m = value((127 << 23) | fraction)
    r = seed(recip_seed(fraction >> 16))
    for _ in range(2):
        t = fmul(m, r)
        t = fsub(np.float32(2.0), t)
        r = fmul(r, t)
    return scale(r, exponent - 127)


def rsqrt(d):
    exponent, fraction = fields(d)
    unbiased = exponent - 127
    odd = unbiased & 1
    half = value(((126 + odd) << 23) | fraction)
    y = seed(rsqrt_seed((odd << 6) | (fraction >> 17)))
    for _ in range(2):
        t = fmul(y, y)
        t = fmul(t, half)
        t = fsub(np.float32(1.5), t)
        y = fmul(y, t)
    return scale(y, unbiased >> 1)


def finite(x):
    return bool(np.isfinite(x))


def model_solve(basis, words, x_energy, e_energy, diag_log2, coefficients, lam=0.0, mu=0.5,
                pivot=2.0 ** -16, step_limit=0.25, gain=1.0 + 0j, diag_floor=16):
    """Return (outcome, delta', c_out) for one OP_SOLVE without a pending comparison."""
    f32 = np.float32
    pair = {addr: (f32(z.real), f32(z.imag)) for addr, z in words.items()}
    if x_energy == 0:
        return 1, None, None
    if any(diag_log2[i] < diag_floor or pair[tri_index(basis, i, i)][0] == 0 for i in range(basis)):
        return 1, None, None
    k = [level >> 1 for level in diag_log2]
    upper = {}
    inverse = []
    for j in range(basis):
        a0 = fadd(scale(pair[tri_index(basis, j, j)][0], 2 * k[j]), f32(lam))
        d = a0
        for kk in range(j):
            u = upper[kk, j]
            d = fsub(d, fadd(fmul(u[0], u[0]), fmul(u[1], u[1])))
        least = fmul(f32(pivot), a0)
        if not (finite(d) and d > 0 and d >= least):
            return 1, None, None
        w = rsqrt(d)
        inverse.append(w)
        for i in range(j + 1, basis):
            entry = pair[tri_index(basis, j, i)]
            s_ = (scale(entry[0], k[i] + k[j]), scale(entry[1], k[i] + k[j]))
            for kk in range(j):
                s_ = csub(s_, cconj_mul(upper[kk, j], upper[kk, i]))
            upper[j, i] = (fmul(s_[0], w), fmul(s_[1], w))
    z = []
    for i in range(basis):
        entry = pair[WS_CORR + i]
        s_ = (scale(entry[0], k[i]), scale(entry[1], k[i]))
        for kk in range(i):
            s_ = csub(s_, cconj_mul(upper[kk, i], z[kk]))
        z.append((fmul(s_[0], inverse[i]), fmul(s_[1], inverse[i])))
    step = [None] * basis
    for i in reversed(range(basis)):
        s_ = z[i]
        for kk in reversed(range(i + 1, basis)):
            s_ = csub(s_, cmul(upper[i, kk], step[kk]))
        step[i] = (fmul(s_[0], inverse[i]), fmul(s_[1], inverse[i]))
    delta = [(scale(v[0], k[i]), scale(v[1], k[i])) for i, v in enumerate(step)]
    norm = f32(0.0)
    for v in step:
        norm = fadd(norm, fadd(fmul(v[0], v[0]), fmul(v[1], v[1])))
    mu32 = f32(mu)
    size = fmul(fmul(fmul(mu32, mu32), norm), recip(f32(fp32_of_int(x_energy))))
    c_new = [(fadd(f32(c.real), fmul(mu32, v[0])), fadd(f32(c.imag), fmul(mu32, v[1])))
             for c, v in zip(coefficients, delta)]
    values = [x for v in delta + c_new for x in v]
    if not size <= f32(step_limit) or not all(finite(x) for x in values):
        return 2, step, None
    total = (f32(0.0), f32(0.0))
    for t in range(basis):
        total = cadd(total, cmul(c_new[t], pair[WS_GAIN + t]))
    m = fadd(fmul(total[0], total[0]), fmul(total[1], total[1]))
    if m == 0 or not finite(m):
        return 2, step, None
    factor = fmul(f32(fp32_of_int(x_energy)), recip(m))
    inverse_gain = (fmul(total[0], factor), -fmul(total[1], factor))
    beta = cmul((f32(gain.real), f32(gain.imag)), inverse_gain)
    if not (finite(beta[0]) and finite(beta[1])):
        return 2, step, None
    return 0, step, [cmul(beta, c) for c in c_new]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build_basis = BUILD_BASIS if dut._name == "sdf_solver" else MAX_BASIS

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.settings.value = 0
        dut.accum_result.value = 0
        dut.accum_ws_req.value = 0
        dut.build_ws_req.value = 0
        dut.host_req.value = 0
        dut.engine_own.value = 0
        dut.swap.value = 0
        dut.rollback.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def ws_write(self, addr, z):
        self.dut.accum_ws_req.value = pack([(1, 1), (1, 1), (10, addr), (64, cbits(z))])
        await FallingEdge(self.dut.clk)
        self.dut.accum_ws_req.value = 0

    async def ws_read(self, addr):
        dut = self.dut
        dut.build_ws_req.value = pack([(1, 1), (1, 0), (10, addr), (64, 0)])
        await FallingEdge(dut.clk)
        dut.build_ws_req.value = 0
        rsp = int(dut.build_ws_rsp.value)
        assert rsp >> 64 & 1, "workspace read not answered"
        return rsp & ((1 << 64) - 1)

    async def host(self, write, addr, data=0):
        """One coefficient window access, returns (error, rdata, clocks)."""
        dut = self.dut
        dut.host_req.value = pack([(1, 1), (1, write), (16, addr), (32, data)])
        for clocks in range(1, 200):
            await FallingEdge(dut.clk)
            rsp = int(dut.host_rsp.value)
            if rsp >> 33 & 1:
                await FallingEdge(dut.clk)
                dut.host_req.value = 0
                await FallingEdge(dut.clk)
                return rsp >> 32 & 1, rsp & 0xFFFFFFFF, clocks
        raise AssertionError("coefficient window access not answered")

    async def run(self, op, branch=0):
        """Start one operation and return (outcome, clocks from start to done)."""
        dut = self.dut
        seq = dut.u_seq if hasattr(dut, "u_seq") else dut.u_dut.u_seq
        dut.start.value = pack_start(op, branch)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        self.phases = {"checks": 0}
        for clocks in range(1, TIMEOUT):
            state = int(seq.state.value)
            if state in PHASES and PHASES[state] not in self.phases:
                self.phases[PHASES[state]] = clocks
            done = int(dut.done.value)
            if done >> 4 & 1:
                await FallingEdge(dut.clk)
                self.phases["done"] = clocks
                return done & 15, clocks
            await FallingEdge(dut.clk)
        raise AssertionError(f"operation {op} did not finish in {TIMEOUT} clocks")

    async def load_problem(self, basis, gram, corr, gain, x_energy, e_energy, diag_log2, **settings):
        self.dut.settings.value = pack_settings(basis, **settings)
        self.dut.accum_result.value = pack_accum(x_energy, e_energy, diag_log2)
        self.words = {}
        for (i, j), (re, im) in gram.items():
            self.words[tri_index(basis, i, j)] = complex(fp32_of_int(re), fp32_of_int(im))
        for i, (re, im) in enumerate(corr):
            self.words[WS_CORR + i] = complex(fp32_of_int(re), fp32_of_int(im))
        for t, (re, im) in enumerate(gain):
            self.words[WS_GAIN + t] = complex(fp32_of_int(re), fp32_of_int(im))
        for addr, z in self.words.items():
            await self.ws_write(addr, z)

    async def write_coefficients(self, branch, coefficients):
        for t in range(self.build_basis):
            c = coefficients[t] if t < len(coefficients) else 0j
            for part, v in enumerate((c.real, c.imag)):
                error, _, _ = await self.host(1, (branch << 8) | (t << 1) | part, bits(v))
                assert not error, f"coefficient write of term {t} refused"


def accuracy_bound(phi, lam, diag_log2):
    """Scaled system matrix A, its condition number and the stated bound."""
    basis = phi.shape[1]
    scale = np.array([2.0 ** -(level // 2) for level in diag_log2])
    gram = phi.conj().T @ phi
    a = scale[:, None] * gram * scale[None, :] + lam * np.eye(basis)
    kappa = np.linalg.cond(a)
    return 4 * math.sqrt(basis) * 2.0 ** -24 * kappa + 2.0 ** -20, kappa, scale


async def solve_case(bench, name, phi, error, x, lam=0.0, coefficients=None, step_limit=0.25):
    """Run one OP_SOLVE and compare delta with lstsq, return the clock count."""
    dut = bench.dut
    basis = phi.shape[1]
    dut._log.info("%s: %d terms, %d samples", name, basis, phi.shape[0])
    gram, corr, gain, x_energy, e_energy, diag_log2 = normal_equations(phi, error, x)
    coefficients = coefficients or [1.0 + 0j] + [0j] * (basis - 1)
    await bench.write_coefficients(0, coefficients)
    await bench.load_problem(basis, gram, corr, gain, x_energy, e_energy, diag_log2, lam=lam,
                             step_limit=step_limit)
    outcome, clocks = await bench.run(OP_SOLVE)
    dut._log.info("%s: outcome %s after %d clocks", name, OUTCOMES.get(outcome, outcome), clocks)
    marks = sorted(bench.phases.items(), key=lambda item: item[1])
    dut._log.info("%s: %s", name, ", ".join(f"{label} {end - start} clocks" for (label, start), (_, end)
                                                in zip(marks, marks[1:])))
    assert outcome == 0, f"{name}: outcome {outcome}"

    # Compare delta with float64 least squares on the same integers
    bound, kappa, scale = accuracy_bound(phi.astype(complex), lam, diag_log2)
    if lam == 0:
        reference = np.linalg.lstsq(phi.astype(complex), error.astype(complex), rcond=None)[0]
    else:
        augmented = np.vstack([phi * scale[None, :], math.sqrt(lam) * np.eye(basis)])
        rhs = np.concatenate([error.astype(complex), np.zeros(basis)])
        reference = scale * np.linalg.lstsq(augmented, rhs, rcond=None)[0]
    delta = np.array([cvalue(await bench.ws_read(WS_STEP + t)) for t in range(basis)]) * scale
    relative = np.linalg.norm(delta - reference) / np.linalg.norm(reference)
    dut._log.info("%s: kappa %.3g, relative error %.3g, bound %.3g, ratio %.3f",
                  name, kappa, relative, bound, relative / bound)
    assert relative <= bound, f"{name}: relative error {relative:.3g} above bound {bound:.3g}"

    # Compare every delta and c_out word with the bit-true model
    expected_outcome, model_step, model_out = model_solve(
        basis, bench.words, x_energy, e_energy, diag_log2, coefficients[:basis], lam=lam,
        step_limit=step_limit)
    assert expected_outcome == 0, f"{name}: model outcome {expected_outcome}"
    mismatches = 0
    for t in range(basis):
        seen = await bench.ws_read(WS_STEP + t)
        want = bits(model_step[t][0]) | (bits(model_step[t][1]) << 32)
        if seen != want:
            mismatches += 1
            dut._log.error("%s: delta'[%d] is %016x, model %016x", name, t, seen, want)
        seen = await bench.ws_read(WS_COEF + t)
        want = bits(model_out[t][0]) | (bits(model_out[t][1]) << 32)
        if seen != want:
            mismatches += 1
            dut._log.error("%s: c_out[%d] is %016x, model %016x", name, t, seen, want)
    dut._log.info("%s: %d of %d words differ from the bit-true model", name, mismatches, 4 * basis)
    assert mismatches == 0, f"{name}: {mismatches} words differ from the bit-true model"

    # Check the gain hold on the written coefficients
    c_new = np.array(coefficients[:basis]) + 0.5 * delta
    gain_sum = sum(c_new[t] * complex(fp32_of_int(gain[t][0]), fp32_of_int(gain[t][1]))
                   for t in range(basis))
    beta = 1.0 / (gain_sum / x_energy)
    expected = beta * c_new
    c_out = np.array([cvalue(await bench.ws_read(WS_COEF + t)) for t in range(basis)])
    gain_error = np.linalg.norm(c_out - expected) / np.linalg.norm(expected)
    dut._log.info("%s: gain hold relative difference %.3g", name, gain_error)
    assert gain_error < 1e-4, f"{name}: c_out differs from the float64 gain hold by {gain_error:.3g}"
    return clocks


@cocotb.test()
async def solves(dut):
    """Identity-like and random well-conditioned solves, then commit and rollback."""
    bench = Bench(dut)
    await bench.reset()
    rng = np.random.default_rng(5)

    # Orthogonal columns give a diagonal Gram matrix
    basis = 8
    samples = 64
    phi = np.zeros((samples, basis), dtype=complex)
    for t in range(basis):
        phi[8 * t:8 * t + 8, t] = rng.integers(-20000, 20000, 8) + 1j * rng.integers(-20000, 20000, 8)
    x = phi[:, 0].copy()
    error = (rng.integers(-3000, 3000, samples) + 1j * rng.integers(-3000, 3000, samples))
    await solve_case(bench, "identity-like", phi, error, x)

    # Random well-conditioned basis at 24 terms
    basis = 24
    samples = 160
    phi = rng.integers(-12000, 12000, (samples, basis)) + 1j * rng.integers(-12000, 12000, (samples, basis))
    x = phi[:, 0].copy()
    error = (rng.integers(-2000, 2000, samples) + 1j * rng.integers(-2000, 2000, samples))
    clocks = await solve_case(bench, "random 24 terms", phi, error, x)
    dut._log.info("random 24 terms: OP_SOLVE took %d clocks against the 6,000 of the specification", clocks)
    assert clocks <= 6000, f"24-term solve took {clocks} clocks"

    # Regularized solve
    await solve_case(bench, "random 24 terms, lambda 0.01", phi, error, x, lam=0.01)

    # Nearly collinear columns, as neighbouring memory lags of one narrow carrier give
    base = rng.integers(-9000, 9000, (samples, 1)) + 1j * rng.integers(-9000, 9000, (samples, 1))
    noise = rng.integers(-300, 300, (samples, basis)) + 1j * rng.integers(-300, 300, (samples, basis))
    collinear = base + noise
    await solve_case(bench, "collinear 24 terms", collinear, error, collinear[:, 0].copy(), step_limit=1e30)

    # Commit stores c_out in the other half and flips CUR
    state = unpack_state(int(dut.coef_state.value), 0)
    c_out = [cvalue(await bench.ws_read(WS_COEF + t)) for t in range(basis)]
    outcome, clocks = await bench.run(OP_COMMIT)
    assert outcome == 0
    after = unpack_state(int(dut.coef_state.value), 0)
    dut._log.info("commit took %d clocks, state %s", clocks, after)
    assert after["cur"] != state["cur"] and after["valid"] and after["prev"] and after["pending"]
    assert after["eps_ref"] == value(int(dut.normalized_error.value))
    for t in (0, 5, basis - 1):
        _, re, _ = await bench.host(0, t << 1)
        _, im, _ = await bench.host(0, (t << 1) | 1)
        expected = c_out[t] if t < basis else 0j
        assert complex(value(re), value(im)) == expected, f"term {t} after commit"

    # A grown error is refused while the comparison is pending, a small one clears it
    gram, corr, gain, x_energy, e_energy, diag_log2 = normal_equations(phi, error, x)
    await bench.load_problem(basis, gram, corr, gain, x_energy, 10 * x_energy, diag_log2)
    outcome, clocks = await bench.run(OP_SOLVE)
    dut._log.info("error ten times the reference energy: outcome %s after %d clocks",
                  OUTCOMES.get(outcome, outcome), clocks)
    assert outcome == 5 and unpack_state(int(dut.coef_state.value), 0)["pending"]
    assert value(int(dut.normalized_error.value)) == 10.0
    await bench.load_problem(basis, gram, corr, gain, x_energy, 0, diag_log2)
    outcome, clocks = await bench.run(OP_SOLVE)
    assert outcome == 0 and not unpack_state(int(dut.coef_state.value), 0)["pending"]
    assert value(int(dut.normalized_error.value)) == 0.0

    # Rollback returns to the written coefficients
    outcome, clocks = await bench.run(OP_ROLLBACK)
    dut._log.info("rollback took %d clocks", clocks)
    assert clocks == 1
    after = unpack_state(int(dut.coef_state.value), 0)
    assert outcome == 0 and after["cur"] == state["cur"] and not after["prev"] and not after["pending"]
    _, re, _ = await bench.host(0, 0)
    assert value(re) == 1.0, "rollback did not restore term 0"

    # A cancelled solve leaves no done, and the next solve is exact again
    await bench.load_problem(basis, gram, corr, gain, x_energy, e_energy, diag_log2)
    dut.start.value = pack_start(OP_SOLVE)
    await FallingEdge(dut.clk)
    dut.start.value = 0
    await ClockCycles(dut.clk, 2000)
    await FallingEdge(dut.clk)
    dut.start.value = pack_start(OP_SOLVE, start=0, cancel=1)
    await FallingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(100):
        assert not int(dut.done.value) >> 4 & 1, "done after a cancel"
        await FallingEdge(dut.clk)
    await solve_case(bench, "random 24 terms after a cancel", phi, error, x)

    # Load copies the current half into the workspace
    outcome, clocks = await bench.run(OP_LOAD)
    assert outcome == 0
    word = await bench.ws_read(WS_COEF)
    assert cvalue(word) == 1.0 + 0j, "load did not copy term 0"
    dut._log.info("load took %d clocks", clocks)


@cocotb.test()
async def solve_40(dut):
    """A random well-conditioned solve at 40 terms in a build with 40 basis terms."""
    bench = Bench(dut)
    await bench.reset()
    rng = np.random.default_rng(7)
    basis = 40
    samples = 240
    phi = rng.integers(-12000, 12000, (samples, basis)) + 1j * rng.integers(-12000, 12000, (samples, basis))
    x = phi[:, 0].copy()
    error = (rng.integers(-2000, 2000, samples) + 1j * rng.integers(-2000, 2000, samples))
    clocks = await solve_case(bench, "random 40 terms", phi, error, x)
    dut._log.info("random 40 terms: OP_SOLVE took %d clocks against the 18,000 of the specification", clocks)
    assert clocks <= 18000, f"40-term solve took {clocks} clocks"


@cocotb.test()
async def store_rules(dut):
    """Host window refusals and the flag rules of host writes and the branch strobes."""
    bench = Bench(dut)
    await bench.reset()
    state = unpack_state(int(dut.coef_state.value), 1)
    assert not state["valid"] and not state["prev"] and not state["pending"] and not state["cur"]

    dut._log.info("refused accesses")
    for write, addr in ((1, (1 << 8) | (1 << 7) | (3 << 1)), (0, (1 << 8) | (24 << 1)),
                        (1, (1 << 8) | (30 << 1)), (0, 1 << 10)):
        error, rdata, clocks = await bench.host(write, addr, bits(2.0))
        assert error and rdata == 0 and clocks == 1, f"access {addr:#x} not refused"
    dut.engine_own.value = 0b0010
    error, _, _ = await bench.host(1, (1 << 8) | (3 << 1), bits(2.0))
    assert error, "write accepted while the engine owns the branch"
    dut.engine_own.value = 0
    assert not unpack_state(int(dut.coef_state.value), 1)["valid"], "refused write changed a flag"

    dut._log.info("a host write sets C_VALID and reads back")
    error, _, clocks = await bench.host(1, (1 << 8) | (3 << 1) | 1, bits(-0.75))
    assert not error and clocks == 1
    error, rdata, _ = await bench.host(0, (1 << 8) | (3 << 1) | 1)
    assert not error and value(rdata) == -0.75
    assert unpack_state(int(dut.coef_state.value), 1)["valid"]

    dut._log.info("rollback without a previous half clears C_VALID, a swap clears every flag")
    dut.rollback.value = 0b0010
    await FallingEdge(dut.clk)
    dut.rollback.value = 0
    state = unpack_state(int(dut.coef_state.value), 1)
    assert not state["valid"] and not state["cur"]
    await bench.host(1, (1 << 8) | (3 << 1), bits(1.0))
    dut.swap.value = 0b0010
    await FallingEdge(dut.clk)
    dut.swap.value = 0
    state = unpack_state(int(dut.coef_state.value), 1)
    assert not state["valid"] and not state["prev"] and not state["pending"]
    assert not unpack_state(int(dut.coef_state.value), 0)["valid"], "strobe reached another branch"

    dut._log.info("a commit without a solve before it changes nothing")
    outcome, clocks = await bench.run(OP_COMMIT, branch=1)
    assert outcome == 0 and clocks == 1
    assert unpack_state(int(dut.coef_state.value), 1) == state


@cocotb.test()
async def build_commit(dut):
    """OP_COMMIT after OP_LOAD keeps the current half and ends the comparison and the rollback copy."""
    bench = Bench(dut)
    await bench.reset()
    rng = np.random.default_rng(11)
    basis = 8
    samples = 64
    phi = np.zeros((samples, basis), dtype=complex)
    for t in range(basis):
        phi[8 * t:8 * t + 8, t] = rng.integers(-20000, 20000, 8) + 1j * rng.integers(-20000, 20000, 8)
    error = (rng.integers(-3000, 3000, samples) + 1j * rng.integers(-3000, 3000, samples))
    await solve_case(bench, "slot solve", phi, error, phi[:, 0].copy())
    outcome, _ = await bench.run(OP_COMMIT)
    committed = unpack_state(int(dut.coef_state.value), 0)
    dut._log.info("after the slot commit: %s", committed)
    assert outcome == 0 and committed["valid"] and committed["prev"] and committed["pending"]

    dut._log.info("software build: load, then the commit that goes with its swap")
    outcome, _ = await bench.run(OP_LOAD)
    assert outcome == 0
    outcome, clocks = await bench.run(OP_COMMIT)
    built = unpack_state(int(dut.coef_state.value), 0)
    dut._log.info("build commit took %d clocks, state %s", clocks, built)
    assert outcome == 0 and clocks == 1
    assert built["valid"] and not built["prev"] and not built["pending"]
    assert built["cur"] == committed["cur"] and built["eps_ref"] == committed["eps_ref"]

    dut._log.info("a later rollback finds no previous half and clears C_VALID")
    outcome, _ = await bench.run(OP_ROLLBACK)
    after = unpack_state(int(dut.coef_state.value), 0)
    assert outcome == 0 and not after["valid"] and after["cur"] == committed["cur"]

    dut._log.info("a load of another branch does not turn a commit into a build commit")
    await bench.write_coefficients(0, [1.0 + 0j])
    outcome, _ = await bench.run(OP_LOAD, branch=1)
    before = unpack_state(int(dut.coef_state.value), 0)
    outcome, _ = await bench.run(OP_COMMIT, branch=0)
    assert unpack_state(int(dut.coef_state.value), 0) == before


@cocotb.test()
async def refusals(dut):
    """A zero Gram matrix and a zero reference energy are refused as ill-conditioned."""
    bench = Bench(dut)
    await bench.reset()
    basis = 8
    gram = {(i, j): (0, 0) for i in range(basis) for j in range(i, basis)}
    corr = [(0, 0)] * basis
    gain = [(0, 0)] * basis
    for diag_floor in (16, 0):
        await bench.load_problem(basis, gram, corr, gain, 1 << 30, 1 << 20, [0] * basis, diag_floor=diag_floor)
        outcome, clocks = await bench.run(OP_SOLVE)
        dut._log.info("zero matrix, floor 2^%d: outcome %s after %d clocks",
                      diag_floor, OUTCOMES.get(outcome, outcome), clocks)
        assert outcome == 1
    await bench.load_problem(basis, gram, corr, gain, 0, 0, [0] * basis, diag_floor=0)
    outcome, clocks = await bench.run(OP_SOLVE)
    dut._log.info("zero reference energy: outcome %s after %d clocks", OUTCOMES.get(outcome, outcome), clocks)
    assert outcome == 1


def test_solver_smoke():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_solver", "test_solver_smoke", here,
        filelists=("rtl/common.f", "rtl/engine.f"),
        build_name="solver-smoke", testcase=["solves", "store_rules", "build_commit", "refusals"])


def test_solver_smoke_40():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_solver_tb", "test_solver_smoke", here,
        filelists=("rtl/common.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_solver_tb.sv",),
        build_name="solver-smoke-40", testcase=["solve_40"])
