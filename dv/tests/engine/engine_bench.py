"""Engine unit drivers"""

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model import engine, fp32
from model.pa import Observation, PowerAmplifier
from model.signals import nr_carrier

MAX_BASIS = 40
BRANCHES = 4
CLOCK_PS = 2712
WATCHDOG = 40000


def pack(fields):
    """Pack (width, value) pairs, most significant first."""
    word = 0
    for width, value in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def fbits(value):
    return fp32.to_bits(np.float32(value))


def pack_start(op=engine.OP_SOLVE, branch=0, start=1, cancel=0, words=4096):
    return pack([(1, start), (2, op), (1, cancel), (2, branch), (1, 0), (13, words)])


def pack_settings(settings, branch=0, others=0):
    """Settings word, with the held lag and probe of settings on the given branch and others on the rest."""
    held = getattr(settings, "held_delay", None)
    fields = [(1, b == branch and getattr(settings, "probe", False)) for b in reversed(range(BRANCHES))]
    for b in reversed(range(BRANCHES)):
        if b == branch:
            fields.append((13, 0 if held is None else (1 << 12) | held))
        else:
            fields.append((13, others))
    for t in reversed(range(MAX_BASIS)):
        term, power = settings.basis[t]
        fields.append((7, (term << 3) | power))
    fields += [(6, settings.basis_count), (8, settings.lag_first), (4, settings.lag_blocks),
               (16, settings.quality), (6, settings.diag_floor),
               (32, fbits(settings.lam)), (32, fbits(settings.mu)), (32, fbits(settings.pivot)),
               (32, fbits(settings.step_limit)), (32, fbits(settings.error_ratio)),
               (32, fbits(settings.gain.imag)), (32, fbits(settings.gain.real))]
    return pack(fields)


def pack_accum(x_energy, e_energy, diag_log2):
    fields = [(50, x_energy), (50, e_energy)]
    for t in reversed(range(MAX_BASIS)):
        fields.append((6, diag_log2[t] if t < len(diag_log2) else 0))
    return pack(fields)


def unpack_accum(word):
    diag = [(word >> (6 * t)) & 63 for t in range(MAX_BASIS)]
    e_energy = (word >> (6 * MAX_BASIS)) & ((1 << 50) - 1)
    x_energy = (word >> (6 * MAX_BASIS + 50)) & ((1 << 50) - 1)
    return x_energy, e_energy, diag


def unpack_peak_node(word):
    return (word >> (6 * MAX_BASIS + 100)) & 63


def unpack_state(word, branch):
    state = (word >> (36 * branch)) & ((1 << 36) - 1)
    return {"valid": state >> 35 & 1, "previous_valid": state >> 34 & 1,
            "compare_pending": state >> 33 & 1, "current": state >> 32 & 1,
            "error_ref": state & 0xFFFFFFFF}


def model_state(state):
    return {"valid": int(state.valid), "previous_valid": int(state.previous_valid),
            "compare_pending": int(state.compare_pending), "current": state.current,
            "error_ref": state.error_ref}


def coef_address(branch, half, term, part):
    return (branch << 8) | (half << 7) | (term << 1) | part


# Capture data through the PA and the observation path
def pa_capture(length, seed, rms=6000, delay=12.4, gain=0.7, phase=1.1, snr_db=40.0, resource_blocks=273):
    x = nr_carrier(length, seed=seed, rms=rms, resource_blocks=resource_blocks)
    y = Observation(delay=delay, gain=gain, phase=phase, snr_db=snr_db, seed=seed)(PowerAmplifier()(x))
    return x, y


def pa_problem(length, basis_count, seed, **channel):
    """Aligned stream and accumulator result of one PA-model capture."""
    settings = engine.Settings(basis_count=basis_count)
    x, y = pa_capture(length, seed, **channel)
    result = engine.align(x, y, settings)
    assert result.outcome == engine.OUTCOME_OK, f"alignment refused: {result.outcome}"
    usable = engine.usable_count(length, settings)
    e = engine.aligned_error(x, y, result, usable)
    lags = engine.default_lags()
    stream = x[3:3 + usable]
    accum = engine.accumulate(stream, e, settings.basis, basis_count, lags)
    phi_re, phi_im = engine.basis_terms(stream, settings.basis, basis_count, lags)
    return settings, accum, phi_re + 1j * phi_im, e[3:]


def accuracy(delta, phi, e, lam, diag_log2):
    """Relative error against lstsq and the bound of the specification."""
    basis_count = phi.shape[1]
    scales = 2.0 ** -np.array([level >> 1 for level in diag_log2[:basis_count]], dtype=np.float64)
    gram = phi.conj().T @ phi
    a = scales[:, None] * gram * scales[None, :] + lam * np.eye(basis_count)
    kappa = np.linalg.cond(a)
    if lam == 0:
        reference = np.linalg.lstsq(phi, e, rcond=None)[0]
    else:
        augmented = np.vstack([phi * scales[None, :], np.sqrt(lam) * np.eye(basis_count)])
        target = np.concatenate([e, np.zeros(basis_count)])
        reference = scales * np.linalg.lstsq(augmented, target, rcond=None)[0]
    error = np.linalg.norm(np.asarray(delta) - reference) / np.linalg.norm(reference)
    bound = 4 * np.sqrt(basis_count) * 2.0 ** -24 * kappa + 2.0 ** -20
    return error, bound, kappa


class SolverBench:
    def __init__(self, dut, max_basis):
        self.dut = dut
        self.max_basis = max_basis
        self.model = engine.Solver(branches=BRANCHES, max_basis=max_basis)
        self.workspace = {}

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("start", "settings", "accum_result", "commit_fit", "commit_held", "accum_ws_req", "build_ws_req",
                     "host_req", "engine_own", "swap", "rollback"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def ws_write_all(self, words):
        dut = self.dut
        for address, word in sorted(words.items()):
            dut.accum_ws_req.value = pack([(1, 1), (1, 1), (10, address), (64, word)])
            await FallingEdge(dut.clk)
            self.workspace[address] = word
        dut.accum_ws_req.value = 0
        await FallingEdge(dut.clk)

    async def ws_read_all(self, addresses):
        dut = self.dut
        values = []
        pending = list(addresses)
        while len(values) < len(addresses):
            if pending:
                dut.build_ws_req.value = pack([(1, 1), (1, 0), (10, pending.pop(0)), (64, 0)])
            else:
                dut.build_ws_req.value = 0
            await FallingEdge(dut.clk)
            response = int(dut.build_ws_rsp.value)
            if response >> 64 & 1:
                values.append(response & ((1 << 64) - 1))
        dut.build_ws_req.value = 0
        await FallingEdge(dut.clk)
        return dict(zip(addresses, values))

    async def host(self, write, address, data=0):
        """One coefficient window access, returns (error, rdata)."""
        dut = self.dut
        dut.host_req.value = pack([(1, 1), (1, write), (16, address), (32, data)])
        for _ in range(400):
            await FallingEdge(dut.clk)
            response = int(dut.host_rsp.value)
            if response >> 33 & 1:
                # Hold the request through the edge that completes it, then drop it
                await FallingEdge(dut.clk)
                dut.host_req.value = 0
                await FallingEdge(dut.clk)
                return response >> 32 & 1, response & 0xFFFFFFFF
        raise AssertionError("coefficient window access not answered in 400 clocks")

    def fit_node(self, branch):
        return int(self.dut.fit_node.value) >> (6 * branch) & 63

    def held_node(self, branch):
        """Held nodes of the branch's current half, LUT 0 first."""
        word = int(self.dut.held_node.value) >> (84 * branch)
        return [(word >> (7 * lut)) & 0x7F for lut in range(12)]

    async def strobe(self, name, branch):
        dut = self.dut
        getattr(dut, name).value = 1 << branch
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0
        await FallingEdge(dut.clk)

    async def run(self, op, branch=0):
        """Start one operation, return (outcome, clocks from start to done)."""
        dut = self.dut
        dut.start.value = pack_start(op, branch)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        for clocks in range(1, WATCHDOG):
            done = int(dut.done.value)
            if done >> 4 & 1:
                await FallingEdge(dut.clk)
                return done & 15, clocks
            await FallingEdge(dut.clk)
        raise AssertionError(f"operation {op} gave no done in {WATCHDOG} clocks")

    async def cancel_after(self, op, branch, clocks):
        """Start one operation and cancel it after some clocks, returns True if done came."""
        dut = self.dut
        dut.start.value = pack_start(op, branch)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        finished = False
        for _ in range(clocks):
            await FallingEdge(dut.clk)
            finished |= bool(int(dut.done.value) >> 4 & 1)
        dut.start.value = pack_start(op, branch, start=0, cancel=1)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        for _ in range(50):
            await FallingEdge(dut.clk)
            finished |= bool(int(dut.done.value) >> 4 & 1)
        return finished

    async def write_coefficients(self, branch, coefficients):
        for t in range(self.max_basis):
            value = coefficients[t] if t < len(coefficients) else 0j
            for part, number in enumerate((value.real, value.imag)):
                error, _ = await self.host(1, coef_address(branch, 0, t, part), fbits(number))
                assert not error, f"write of term {t} refused"
                self.model.host_write(branch, 0, t, part, fbits(number))

    def state(self, branch):
        return unpack_state(int(self.dut.coef_state.value), branch)

    def check_state(self, branch, label):
        seen = self.state(branch)
        expected = model_state(self.model.branches[branch])
        assert seen == expected, f"{label}: branch {branch} state {seen}, expected {expected}"
