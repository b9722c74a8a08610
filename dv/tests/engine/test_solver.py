"""Solver against the engine model and numpy.linalg.lstsq."""

from dataclasses import replace
from pathlib import Path

import numpy as np
import cocotb
import pytest

from engine_bench import (SolverBench, accuracy, coef_address, fbits, model_state, pack_accum,
                          pack_settings, pa_problem, unpack_state)
from model import engine, fp32

HERE = Path(__file__).parent
OUTCOME = engine.OUTCOME_NAMES


# Build problems from integer basis samples
def random_problem(rng, basis_count, length, kind="random", amplitude=4000, error_scale=0.02):
    """Integer basis samples, error and accumulator result of a synthetic problem."""
    phi = (np.round(rng.normal(0, amplitude, (length, basis_count)))
           + 1j * np.round(rng.normal(0, amplitude, (length, basis_count))))
    if kind == "near singular":
        # Make the last column nearly collinear with the first, so the pivot is small but passes
        noise = np.round(rng.normal(0, amplitude * 0.02, length)) + 1j * np.round(rng.normal(0, amplitude * 0.02, length))
        phi[:, -1] = phi[:, 0] + noise
    elif kind == "rank deficient":
        phi[:, -1] = phi[:, 0]
    elif kind == "silent":
        phi[:] = 0
    phi = np.clip(phi.real, -32768, 32767) + 1j * np.clip(phi.imag, -32768, 32767)
    truth = (rng.normal(0, error_scale, basis_count) + 1j * rng.normal(0, error_scale, basis_count))
    e = np.round(phi @ truth + rng.normal(0, 20, length) + 1j * rng.normal(0, 20, length))
    if kind == "silent":
        e[:] = 0
    x = phi[:, 0]
    return phi, e, sums_of(phi, e, x)


def sums_of(phi, e, x):
    """Accumulator result of integer basis samples, as sdf_basis_accum forms it."""
    basis_count = phi.shape[1]
    re = np.asarray(phi.real, dtype=np.int64)
    im = np.asarray(phi.imag, dtype=np.int64)
    e_re, e_im = np.asarray(e.real, dtype=np.int64), np.asarray(e.imag, dtype=np.int64)
    x_re, x_im = np.asarray(x.real, dtype=np.int64), np.asarray(x.imag, dtype=np.int64)
    gram = {(i, j): engine.conj_dot(re[:, i], im[:, i], re[:, j], im[:, j])
            for i in range(basis_count) for j in range(i, basis_count)}
    corr = [engine.conj_dot(re[:, i], im[:, i], e_re, e_im) for i in range(basis_count)]
    gain_corr = [engine.conj_dot(x_re, x_im, re[:, t], im[:, t]) for t in range(basis_count)]
    x_energy = engine.conj_dot(x_re, x_im, x_re, x_im)[0]
    e_energy = engine.conj_dot(e_re, e_im, e_re, e_im)[0]
    diag = [max(gram[(i, i)][0].bit_length() - 1, 0) for i in range(basis_count)]
    words = {}
    for (i, j), value in gram.items():
        words[engine.tri_index(basis_count, i, j)] = fp32.cbits(fp32.cfrom_int(*value))
    for i, value in enumerate(corr):
        words[engine.WS_CORR + i] = fp32.cbits(fp32.cfrom_int(*value))
    for t, value in enumerate(gain_corr):
        words[engine.WS_GAIN + t] = fp32.cbits(fp32.cfrom_int(*value))
    return engine.AccumResult(gram, corr, gain_corr, x_energy, e_energy, diag, words,
                              engine.pass_count(basis_count))


def identity(basis_count):
    return [1.0 + 0j] + [0j] * (basis_count - 1)


def word_name(basis_count, address):
    if address >= engine.WS_COEF:
        return f"c_out[{address - engine.WS_COEF}]"
    if address >= engine.WS_STEP:
        return f"delta[{address - engine.WS_STEP}]"
    if address >= engine.WS_FORWARD:
        return f"z[{address - engine.WS_FORWARD}]"
    for i in range(basis_count):
        if address < engine.tri_index(basis_count, i + 1, i + 1) or i == basis_count - 1:
            j = address - engine.tri_index(basis_count, i, i) + i
            return f"w[{i}]" if i == j else f"U[{i}][{j}]"
    return str(address)


def describe(word):
    value = fp32.to_complex(fp32.from_cbits(word))
    return f"{word:#018x} ({value.real:.8g}, {value.imag:.8g})"


async def solve_case(bench, label, settings, accum, branch=0, coefficients=None, phi=None, e=None):
    """Run OP_SOLVE on the RTL and the model and compare every defined output."""
    dut = bench.dut
    if coefficients is not None:
        await bench.write_coefficients(branch, coefficients)
    dut.settings.value = pack_settings(settings, branch)
    dut.accum_result.value = pack_accum(accum.x_energy, accum.e_energy, accum.diag_log2)
    await bench.ws_write_all(accum.words)

    expected = bench.model.solve(branch, settings, accum, bench.workspace)
    bench.expected = expected
    outcome, clocks = await bench.run(engine.OP_SOLVE, branch)
    dut._log.info("%s: %d terms, outcome %s after %d clocks (model %s%s)", label, settings.basis_count,
                  OUTCOME.get(outcome, outcome), clocks, OUTCOME[expected.outcome],
                  f", {expected.stage}" if expected.stage else "")
    failures = []
    if outcome != expected.outcome:
        failures.append(f"outcome {OUTCOME.get(outcome, outcome)}, expected {OUTCOME[expected.outcome]}")
    seen_error = int(dut.normalized_error.value)
    if seen_error != expected.normalized_error:
        failures.append(f"normalized error {seen_error:#010x}, expected {expected.normalized_error:#010x}")
    seen_state = unpack_state(int(dut.coef_state.value), branch)
    if seen_state != model_state(bench.model.branches[branch]):
        failures.append(f"state {seen_state}, expected {model_state(bench.model.branches[branch])}")

    # Compare the workspace words that the outcome defines
    checked = 0
    if expected.outcome == engine.OUTCOME_OK or expected.stage in ("step limit", "probe step"):
        addresses = sorted(expected.words)
        seen = await bench.ws_read_all(addresses)
        wrong = [address for address in addresses if seen[address] != expected.words[address]]
        checked = len(addresses)
        for address in wrong[:6]:
            failures.append(f"{word_name(settings.basis_count, address)} at {address}: "
                            f"{describe(seen[address])}, expected {describe(expected.words[address])}")
        if wrong:
            failures.append(f"{len(wrong)} of {checked} workspace words differ")
    dut._log.info("%s: %d workspace words compared, %s", label, checked,
                  "all equal" if not failures else f"{len(failures)} differences")

    if phi is not None and expected.delta:
        error, bound, kappa = accuracy(expected.delta, phi, e, float(np.float32(settings.lam)),
                                       accum.diag_log2)
        dut._log.info("%s: relative error %.3g, bound %.3g (ratio %.3f), kappa %.3g", label, error,
                      bound, error / bound, kappa)
        if not error <= bound:
            failures.append(f"relative error {error:.3g} above the bound {bound:.3g}")
    return failures, clocks


def start_bench(dut):
    max_basis = 40 if dut._name == "sdf_solver_tb" else 24
    return SolverBench(dut, max_basis)


@cocotb.test()
async def pa_solves(dut):
    """Bit-true solves on PA-model captures at 8, 24 and 40 terms."""
    bench = start_bench(dut)
    await bench.reset()
    failures = []
    cases = ((8, 1024, 11), (24, 2048, 12), (40, 2048, 13))
    for basis_count, length, seed in cases:
        if basis_count > bench.max_basis:
            continue
        settings, accum, phi, e = pa_problem(length, basis_count, seed)
        settings.step_limit = 1.0e6
        label = f"PA capture of {length} samples"
        found, clocks = await solve_case(bench, label, settings, accum, 0, identity(basis_count), phi, e)
        bound = engine.solve_clocks_bound(basis_count)
        if clocks > bound:
            found.append(f"{clocks} clocks above the bound of {bound}")
        failures += [f"{basis_count} terms: {text}" for text in found]
    assert not failures, "; ".join(failures)


@cocotb.test()
async def random_solves(dut):
    """Bit-true solves of random, near-singular and regularized problems."""
    bench = start_bench(dut)
    await bench.reset()
    rng = np.random.default_rng(31)
    failures = []
    cases = (("well conditioned", 8, "random", 0.0), ("well conditioned", 24, "random", 0.0),
             ("near singular", 8, "near singular", 0.0), ("regularized", 24, "near singular", 2.0 ** -6),
             ("well conditioned", 40, "random", 0.0))
    for label, basis_count, kind, lam in cases:
        if basis_count > bench.max_basis:
            continue
        phi, e, accum = random_problem(rng, basis_count, 1024, kind)
        settings = engine.Settings(basis_count=basis_count, lam=lam, step_limit=1.0e6)
        coefficients = list(rng.normal(0, 0.3, basis_count) + 1j * rng.normal(0, 0.3, basis_count))
        found, _ = await solve_case(bench, label, settings, accum, 1, coefficients, phi, e)
        failures += [f"{label}, {basis_count} terms: {text}" for text in found]
    assert not failures, "; ".join(failures)


@cocotb.test()
async def refusals(dut):
    """Silent, very low-power and rank-deficient data, and the step limit."""
    bench = start_bench(dut)
    await bench.reset()
    rng = np.random.default_rng(41)
    failures = []

    # Refuse a silent capture
    phi, e, accum = random_problem(rng, 8, 1024, "silent")
    found, _ = await solve_case(bench, "silent capture", engine.Settings(basis_count=8), accum, 0,
                                identity(8))
    failures += [f"silent: {text}" for text in found]

    # Refuse very low power, every diagonal sum below 2^16
    phi, e, accum = random_problem(rng, 8, 1024, amplitude=3)
    found, _ = await solve_case(bench, "low power", engine.Settings(basis_count=8), accum, 0)
    failures += [f"low power: {text}" for text in found]
    assert max(accum.diag_log2) < 16

    # Refuse a zero diagonal at a floor of 0
    phi, e, accum = random_problem(rng, 8, 1024)
    phi[:, 3] = 0
    accum = sums_of(phi, e, phi[:, 0])
    found, _ = await solve_case(bench, "zero term at floor 0", engine.Settings(basis_count=8, diag_floor=0),
                                accum, 0)
    failures += [f"zero term: {text}" for text in found]

    # Refuse a rank-deficient basis
    phi, e, accum = random_problem(rng, 24, 1024, "rank deficient")
    found, _ = await solve_case(bench, "rank deficient", engine.Settings(basis_count=24), accum, 0)
    failures += [f"rank deficient: {text}" for text in found]

    # Refuse a step above the limit
    phi, e, accum = random_problem(rng, 8, 1024, error_scale=2.0)
    found, _ = await solve_case(bench, "large step", engine.Settings(basis_count=8), accum, 0)
    failures += [f"step limit: {text}" for text in found]
    assert not failures, "; ".join(failures)


@cocotb.test()
async def step_limit(dut):
    """First loop steps at low and high drive, faulty captures and the limit's edge, at the reset settings."""
    from tests.top_loop.step_cases import first_steps
    bench = start_bench(dut)
    await bench.reset()
    failures = []

    # Pass sound steps and refuse faulty ones at the reset limit
    cases = ((("quiet", None), ("quiet", "half"), ("louder", None), ("louder", "compressed")))
    edge = None
    for name, fault in cases:
        settings, accum, model = first_steps(name, [fault])[fault]
        intended = engine.OUTCOME_OK if fault is None else engine.OUTCOME_DIVERGING
        assert model.outcome == intended, f"{name}, {fault}: model {OUTCOME[model.outcome]} {model.stage}"
        label = f"{name} {fault or 'sound'}, step {model.step:.4f}"
        found, _ = await solve_case(bench, label, settings, accum, 0, identity(settings.basis_count))
        failures += [f"{label}: {text}" for text in found]
        if name == "louder" and fault is None:
            edge = settings, accum, model.step

    # Pass a step equal to the limit, refuse it one ulp below and at a NaN limit
    settings, accum, step = edge
    for label, limit, intended in (("limit at the step", step, engine.OUTCOME_OK),
                                   ("limit one ulp below", np.nextafter(np.float32(step), 0), engine.OUTCOME_DIVERGING),
                                   ("NaN limit", float("nan"), engine.OUTCOME_DIVERGING)):
        settings.step_limit = float(limit)
        state = engine.BranchState()
        state.halves[0] = [fp32.cbits((np.float32(1), np.float32(0)))] + [0] * (engine.MAX_BASIS - 1)
        model = engine.solve(settings, accum.x_energy, accum.e_energy, accum.diag_log2, dict(accum.words), state)
        assert model.outcome == intended, f"{label}: model {OUTCOME[model.outcome]} {model.stage}"
        found, _ = await solve_case(bench, label, settings, accum, 1, identity(settings.basis_count))
        failures += [f"{label}: {text}" for text in found]
    assert not failures, "; ".join(failures)


@cocotb.test()
async def probe_step(dut):
    """A probe solve passes only a step within a quarter of the last step of its branch, which every solve keeps."""
    from tests.top_loop.step_cases import first_steps
    bench = start_bench(dut)
    await bench.reset()
    cases = first_steps("quiet", [None, "eighth", "quarter"])
    failures = []

    # Refuse a probe after reset, then follow one branch from a refused step
    sequence = ((1, None, True, engine.OUTCOME_DIVERGING),
                (2, "quarter", False, engine.OUTCOME_DIVERGING),
                (2, "eighth", True, engine.OUTCOME_OK),
                (2, "eighth", True, engine.OUTCOME_DIVERGING),
                (2, None, True, engine.OUTCOME_OK))
    for branch, fault, probe, intended in sequence:
        settings, accum, model = cases[fault]
        settings = replace(settings, probe=probe)
        label = f"branch {branch}, {fault or 'sound'}{' probe' if probe else ''}, step {model.step:.4f}"
        found, _ = await solve_case(bench, label, settings, accum, branch, identity(settings.basis_count))
        if bench.expected.outcome != intended:
            found.append(f"model outcome {OUTCOME[bench.expected.outcome]} {bench.expected.stage}, "
                         f"intended {OUTCOME[intended]}")
        failures += [f"{label}: {text}" for text in found]
        dut._log.info(f"{label}: {bench.expected.stage or 'accepted'}, branch keeps step "
                      f"{bench.model.branches[branch].last_step:.4f}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def edge_solves(dut):
    """Random settings, pivot fraction, gain hold and non-finite refusals, the error ratio edge."""
    bench = start_bench(dut)
    await bench.reset()
    rng = np.random.default_rng(61)
    failures = []

    # Solve small problems with random settings
    for index in range(8):
        basis_count = int(rng.integers(1, 13))
        phi, e, accum = random_problem(rng, basis_count, 256)
        settings = engine.Settings(basis_count=basis_count, lam=float(rng.choice([0.0, 2.0 ** -12, 0.01])),
                                   mu=float(rng.uniform(0.1, 1.0)), step_limit=1.0e6,
                                   gain=complex(rng.normal(0, 1), rng.normal(0, 1)))
        coefficients = list(rng.normal(0, 0.5, basis_count) + 1j * rng.normal(0, 0.5, basis_count))
        found, _ = await solve_case(bench, f"random settings {index}", settings, accum, index % 4,
                                    coefficients, phi, e)
        failures += [f"random settings {index}: {text}" for text in found]

    # Refuse a pivot below its fraction
    phi, e, accum = random_problem(rng, 8, 512, "near singular")
    found, _ = await solve_case(bench, "pivot fraction", engine.Settings(basis_count=8, pivot=2.0 ** -4),
                                accum, 0)
    failures += [f"pivot fraction: {text}" for text in found]

    # Treat a subnormal lambda as zero
    settings = engine.Settings(basis_count=8, lam=1.0e-40, step_limit=1.0e6)
    found, _ = await solve_case(bench, "subnormal lambda", settings, accum, 0, phi=phi, e=e)
    failures += [f"subnormal lambda: {text}" for text in found]

    # Refuse a zero gain sum
    phi, e, accum = random_problem(rng, 6, 512)
    for t in range(6):
        accum.words[engine.WS_GAIN + t] = 0
    found, _ = await solve_case(bench, "zero gain sum", engine.Settings(basis_count=6, step_limit=1.0e6), accum, 0)
    failures += [f"zero gain sum: {text}" for text in found]

    # Refuse an infinite coefficient
    phi, e, accum = random_problem(rng, 6, 512)
    found, _ = await solve_case(bench, "infinite coefficient", engine.Settings(basis_count=6, step_limit=1.0e6),
                                accum, 1, [complex(np.inf, 0)] + [0j] * 5)
    failures += [f"infinite coefficient: {text}" for text in found]

    # Compare an error of exactly the ratio, then one just above it
    phi, e, accum = random_problem(rng, 6, 512)
    settings = engine.Settings(basis_count=6, step_limit=1.0e6)
    found, _ = await solve_case(bench, "reference error", settings, accum, 2, identity(6))
    failures += found
    for label, energy, intended in (
            ("error at the ratio", 2 * accum.e_energy, engine.OUTCOME_OK),
            ("error above the ratio", 4 * accum.e_energy + (accum.e_energy >> 20) + 1, engine.OUTCOME_ERROR_GREW)):
        await bench.run(engine.OP_COMMIT, 2)
        bench.model.commit(2, settings, bench.workspace)
        grown = engine.AccumResult(accum.gram, accum.corr, accum.gain_corr, accum.x_energy, energy,
                                   accum.diag_log2, accum.words, accum.passes)
        assert bench.model.branches[2].compare_pending
        found, _ = await solve_case(bench, label, settings, grown, 2)
        failures += [f"{label}: {text}" for text in found]
        assert bench.model.last is not None or intended != engine.OUTCOME_OK
    assert not failures, "; ".join(failures)


@cocotb.test()
async def store_operations(dut):
    """Coefficient window, load, commit, rollback, swap and the error comparison."""
    bench = start_bench(dut)
    await bench.reset()
    model = bench.model
    rng = np.random.default_rng(51)
    failures = []

    # Fit node of each branch's current half, kept here from the rules of the store
    limits = {branch: [63, 63] for branch in range(4)}

    def check(branch, label):
        seen = bench.state(branch)
        expected = model_state(model.branches[branch])
        if seen != expected:
            failures.append(f"{label}: state {seen}, expected {expected}")
        limit = limits[branch][model.branches[branch].current]
        if bench.fit_node(branch) != limit:
            failures.append(f"{label}: fit node {bench.fit_node(branch)}, expected {limit}")

    def commit_limit(branch, before, limit):
        """Store the limit with the half that a commit after a slot wrote."""
        if model.branches[branch].current != before:
            limits[branch][model.branches[branch].current] = limit

    def host_written(branch):
        limits[branch][model.branches[branch].current] = 63

    check(2, "after reset")

    # Refuse window accesses
    dut._log.info("refused window accesses")
    for write, address, label in ((1, coef_address(2, 1, 0, 0), "write to the previous half"),
                                  (1, coef_address(2, 0, bench.max_basis, 0), "term above the build"),
                                  (0, coef_address(2, 0, 61, 1), "read of term 61"),
                                  (1, coef_address(2, 0, 0, 0) | (1 << 10), "upper address bit")):
        error, _ = await bench.host(write, address, fbits(1.0))
        if not error:
            failures.append(f"{label} accepted")
    check(2, "after refused writes")

    # Write and read the current half
    dut._log.info("window writes and reads on branch 2")
    coefficients = list(rng.normal(0, 0.3, bench.max_basis) + 1j * rng.normal(0, 0.3, bench.max_basis))
    await bench.write_coefficients(2, coefficients)
    host_written(2)
    check(2, "after writes")
    for t in (0, 5, bench.max_basis - 1):
        for part, value in enumerate((coefficients[t].real, coefficients[t].imag)):
            error, data = await bench.host(0, coef_address(2, 0, t, part))
            if error or data != fbits(value):
                failures.append(f"read of term {t} part {part}: error {error}, {data:#x}, "
                                f"expected {fbits(value):#x}")

    # Refuse a write while the engine owns the branch
    dut.engine_own.value = 1 << 2
    error, _ = await bench.host(1, coef_address(2, 0, 1, 0), fbits(9.0))
    dut.engine_own.value = 0
    if not error:
        failures.append("write accepted while the engine owns the branch")
    error, data = await bench.host(0, coef_address(2, 0, 1, 0))
    if data != fbits(coefficients[1].real):
        failures.append("refused write changed the store")

    # Load into the workspace
    dut._log.info("load of branch 2")
    basis_count = 8
    settings = engine.Settings(basis_count=basis_count, step_limit=1.0e6)
    dut.settings.value = pack_settings(settings)
    outcome, clocks = await bench.run(engine.OP_LOAD, 2)
    model.load(2, bench.workspace)
    dut._log.info("load: outcome %s after %d clocks", OUTCOME.get(outcome, outcome), clocks)
    if outcome != engine.OUTCOME_OK or clocks > 100:
        failures.append(f"load: outcome {outcome} after {clocks} clocks")
    addresses = [engine.WS_COEF + t for t in range(bench.max_basis)]
    seen = await bench.ws_read_all(addresses)
    wrong = [a - engine.WS_COEF for a in addresses if seen[a] != bench.workspace[a]]
    if wrong:
        failures.append(f"load: terms {wrong} differ")

    # Commit after a software build, which keeps the limit
    dut.commit_fit.value = 11
    before = model.branches[2].current
    outcome, clocks = await bench.run(engine.OP_COMMIT, 2)
    model.commit(2, settings, bench.workspace)
    commit_limit(2, before, 11)
    check(2, "commit after a load")

    # Solve and commit, then grow the error
    dut._log.info("solve, commit and an error that grew on branch 2")
    phi, e, accum = random_problem(rng, basis_count, 1024, error_scale=0.02)
    found, _ = await solve_case(bench, "first solve", settings, accum, 2)
    failures += found
    dut.commit_fit.value = 23
    before = model.branches[2].current
    outcome, clocks = await bench.run(engine.OP_COMMIT, 2)
    model.commit(2, settings, bench.workspace)
    commit_limit(2, before, 23)
    dut._log.info("commit with fit node 23: branch 2 reads %d", bench.fit_node(2))
    dut._log.info("commit: outcome %s after %d clocks", OUTCOME.get(outcome, outcome), clocks)
    if clocks > 100:
        failures.append(f"commit took {clocks} clocks")
    check(2, "after commit")
    for t in range(bench.max_basis):
        for part in range(2):
            error, data = await bench.host(0, coef_address(2, 0, t, part))
            _, expected = model.host_read(2, 0, t, part)
            if error or data != expected:
                failures.append(f"committed term {t} part {part}: {data:#x}, expected {expected:#x}")
                break
    error, data = await bench.host(0, coef_address(2, 1, 3, 0))
    if data != fbits(coefficients[3].real):
        failures.append("previous half does not hold the written coefficients")

    grown = sums_of(phi, e * 4, phi[:, 0])
    found, _ = await solve_case(bench, "grown error", settings, grown, 2)
    failures += found

    # Roll back with and without a previous half, then strobe
    dut._log.info("rollbacks and swap on branch 2")
    outcome, _ = await bench.run(engine.OP_ROLLBACK, 2)
    model.rollback_op(2)
    check(2, "first rollback")
    outcome, _ = await bench.run(engine.OP_ROLLBACK, 2)
    model.rollback_op(2)
    check(2, "second rollback")
    await bench.write_coefficients(2, coefficients)
    host_written(2)
    await bench.strobe("swap", 2)
    model.swap(2)
    check(2, "swap strobe")
    await bench.write_coefficients(2, coefficients)
    host_written(2)
    await bench.strobe("rollback", 2)
    model.rollback(2)
    check(2, "rollback strobe")

    # Commit after a solve of another branch
    await bench.write_coefficients(3, coefficients)
    host_written(3)
    found, _ = await solve_case(bench, "solve of branch 3", settings, accum, 3)
    failures += found
    before = model.branches[2].current
    outcome, _ = await bench.run(engine.OP_COMMIT, 2)
    model.commit(2, settings, bench.workspace)
    commit_limit(2, before, 23)
    check(2, "commit of another branch")
    check(3, "commit of another branch")

    # Commit after a cancelled solve
    dut._log.info("cancelled solve and commit on branch 3")
    model.solve(3, settings, accum, dict(bench.workspace))
    model.cancel()
    if await bench.cancel_after(engine.OP_SOLVE, 3, 200):
        failures.append("done of a cancelled solve")
    before = model.branches[3].current
    outcome, _ = await bench.run(engine.OP_COMMIT, 3)
    model.commit(3, settings, bench.workspace)
    commit_limit(3, before, 23)
    check(3, "commit after a cancelled solve")

    # Commit a slot on branch 3 with its own limit, then overwrite one part from the host
    dut._log.info("node limits of branch 3: a slot commit and a host write")
    found, _ = await solve_case(bench, "second solve of branch 3", settings, accum, 3)
    failures += found
    dut.commit_fit.value = 40
    before = model.branches[3].current
    outcome, _ = await bench.run(engine.OP_COMMIT, 3)
    model.commit(3, settings, bench.workspace)
    commit_limit(3, before, 40)
    check(3, "slot commit with node limit 40")
    dut.commit_fit.value = 5
    await bench.host(1, coef_address(3, 0, 2, 1), fbits(0.25))
    model.host_write(3, 0, 2, 1, fbits(0.25))
    host_written(3)
    check(3, "host write after the commit")
    assert not failures, "; ".join(failures)


def pack_held(nodes):
    return sum(node << (7 * lut) for lut, node in enumerate(nodes))


@cocotb.test()
async def node_words(dut):
    """Node words of the window, the nodes kept by commits and rollbacks, and their reset by a coefficient write."""
    bench = start_bench(dut)
    await bench.reset()
    model = bench.model
    rng = np.random.default_rng(77)
    failures = []
    words = [(62, 0), (62, 1), (63, 0), (63, 1)]

    async def compare(branch, label):
        for half in range(2):
            for term, part in words:
                error, data = await bench.host(0, coef_address(branch, half, term, part))
                _, expected = model.host_read(branch, half, term, part)
                if error or data != expected:
                    failures.append(f"{label}: half {half} word ({term}, {part}) reads {data:#x} error {error}, "
                                    f"expected {expected:#x}")
        state = model.branches[branch]
        if bench.fit_node(branch) != state.fit or bench.held_node(branch) != state.held:
            failures.append(f"{label}: ports give fit node {bench.fit_node(branch)} and held nodes "
                            f"{bench.held_node(branch)}, expected {state.fit} and {state.held}")
        dut._log.info("%s: branch %d fit node %d, held nodes %s", label, branch, bench.fit_node(branch),
                      bench.held_node(branch))

    await compare(1, "after reset")

    dut._log.info("write the node words of branch 1, a held node over 64 among them")
    values = [0x1234_5629, 0x7F41_2A05, 0x0000_3F00, 0x0102_0340]
    for (term, part), value in zip(words, values):
        error, _ = await bench.host(1, coef_address(1, 0, term, part), value)
        model.host_write(1, 0, term, part, value)
        if error:
            failures.append(f"node word ({term}, {part}) refused")
    await compare(1, "after node writes")
    if bench.state(1)["valid"]:
        failures.append("a node write set C_VALID")

    dut._log.info("refused node writes: previous half and engine ownership")
    error, _ = await bench.host(1, coef_address(1, 1, 62, 0), 5)
    if not error:
        failures.append("node write to the previous half accepted")
    dut.engine_own.value = 1 << 1
    error, _ = await bench.host(1, coef_address(1, 0, 63, 0), 0)
    dut.engine_own.value = 0
    if not error:
        failures.append("node write accepted while the engine owns the branch")
    await compare(1, "after refused node writes")

    dut._log.info("a coefficient write resets the nodes of the current half")
    coefficients = list(rng.normal(0, 0.3, bench.max_basis) + 1j * rng.normal(0, 0.3, bench.max_basis))
    await bench.write_coefficients(1, coefficients)
    await compare(1, "after coefficient writes")

    dut._log.info("slot commit with fit node 46 and LUT held nodes 36 to 47, then a rollback")
    basis_count = 8
    settings = engine.Settings(basis_count=basis_count, step_limit=1.0e6)
    dut.settings.value = pack_settings(settings)
    phi, e, accum = random_problem(rng, basis_count, 1024, error_scale=0.02)
    found, _ = await solve_case(bench, "solve of branch 1", settings, accum, 1)
    failures += found
    held = [36 + lut for lut in range(12)]
    dut.commit_fit.value = 46
    dut.commit_held.value = pack_held(held)
    await bench.run(engine.OP_COMMIT, 1)
    model.commit(1, settings, bench.workspace, fit=46, held=held)
    await compare(1, "after slot commit")
    await bench.run(engine.OP_ROLLBACK, 1)
    model.rollback_op(1)
    await compare(1, "after rollback")

    dut._log.info("a software build's commit keeps the fit node and stores the held nodes")
    await bench.run(engine.OP_LOAD, 1)
    model.load(1, bench.workspace)
    held = [64 - lut for lut in range(12)]
    dut.commit_fit.value = 9
    dut.commit_held.value = pack_held(held)
    await bench.run(engine.OP_COMMIT, 1)
    model.commit(1, settings, bench.workspace, fit=9, held=held)
    await compare(1, "after build commit")
    assert not failures, "; ".join(failures)


# Sweep the accuracy on the model alone
@pytest.mark.parametrize("basis_count", [8, 24, 40])
@pytest.mark.parametrize("length", [1024, 2048, 8192])
def test_solver_accuracy_pa_model(basis_count, length):
    """PA-model captures, engine model against lstsq.

    This sweep runs on the engine model alone, not on the RTL, to keep the
    simulation time small. The RTL cases above show the model bit-true to the
    RTL at 8, 24 and 40 terms on captures of 1,024 and 2,048 samples.
    """
    settings, accum, phi, e = pa_problem(length, basis_count, seed=100 + basis_count + length)
    settings.step_limit = 1.0e6
    workspace = dict(accum.words)
    state = engine.BranchState()
    state.halves[0] = [fp32.cbits((np.float32(1), np.float32(0)))] + [0] * 39
    result = engine.solve(settings, accum.x_energy, accum.e_energy, accum.diag_log2, workspace, state)
    print(f"PA capture, {basis_count} terms, {length} samples: {OUTCOME[result.outcome]} {result.stage}")
    assert result.delta, f"no step computed: {OUTCOME[result.outcome]}, {result.stage}"
    error, bound, kappa = accuracy(result.delta, phi, e, 0.0, accum.diag_log2)
    print(f"  relative error {error:.3g}, bound {bound:.3g} (ratio {error / bound:.3f}), kappa {kappa:.3g}")
    assert error <= bound


@pytest.mark.parametrize("basis_count", [8, 24, 40])
@pytest.mark.parametrize("kind,lam", [("random", 0.0), ("near singular", 0.0), ("near singular", 2.0 ** -6)])
def test_solver_accuracy_random_model(basis_count, kind, lam):
    """Random, near-singular and regularized problems, engine model against lstsq.

    This sweep runs on the engine model alone, not on the RTL. The RTL cases
    above cover the same kinds of problem bit for bit.
    """
    rng = np.random.default_rng(basis_count * 7 + int(lam > 0))
    phi, e, accum = random_problem(rng, basis_count, 2048, kind)
    settings = engine.Settings(basis_count=basis_count, lam=lam, step_limit=1.0e6)
    workspace = dict(accum.words)
    state = engine.BranchState()
    state.halves[0] = [0] * 40
    result = engine.solve(settings, accum.x_energy, accum.e_energy, accum.diag_log2, workspace, state)
    print(f"{kind}, lambda {lam}, {basis_count} terms: {OUTCOME[result.outcome]} {result.stage}")
    assert result.delta, f"no step computed: {OUTCOME[result.outcome]}, {result.stage}"
    error, bound, kappa = accuracy(result.delta, phi, e, lam, accum.diag_log2)
    print(f"  relative error {error:.3g}, bound {bound:.3g} (ratio {error / bound:.3f}), kappa {kappa:.3g}")
    assert error <= bound


# Run the RTL on the 40-term harness
def run_solver(testcase):
    from common.sim import run
    run("sdf_solver_tb", "test_solver", HERE, filelists=("rtl/common.f", "rtl/engine.f"),
        extra_sources=(HERE / "sdf_solver_tb.sv",), build_name="solver-40", testcase=testcase)


def test_solver_pa():
    run_solver("pa_solves")


def test_solver_random():
    run_solver("random_solves")


def test_solver_refusals():
    run_solver("refusals")


def test_solver_edges():
    run_solver("edge_solves")


def test_solver_step_limit():
    run_solver("step_limit")


def test_solver_probe():
    run_solver("probe_step")


def test_solver_store():
    run_solver("store_operations")


def test_solver_node_words():
    run_solver("node_words")
