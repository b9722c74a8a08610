"""Closed-loop tests of the top level"""

import time
from dataclasses import dataclass, replace

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model import dpd, engine, fp32
from tb.bench import resolved, unpack_words
from loop_model import CARRIER_RMS, CHECK_LAMBDA, LOOP_BASIS_COUNT, check_step, measure_aclr, rebuild
from loop_run import ACLR_SAMPLES, BUILD_SLOT, EXPECTED_LAG, OUTCOMES, POLL_CLOCKS, LoopTop

MAX_SLOTS = 16
ACLR_GAIN_DB = 20.0
SLOT_LIMIT = 147456
OUTCOME_TO_IRQ = 3

# Make the slot exactly one period of the carrier waveform (three clocks per sample), so every
# ACLR record after a slot end covers the same part of the waveform. Records of a periodic
# waveform otherwise fall on halves with different peaks and alternate by up to 17 dB.
LOOP_PERIOD = 8192
LOOP_SLOT = 3 * LOOP_PERIOD

# Allow FP32 rounding of the gain hold against the float64 sum
GAIN_ROUNDING = 2.0 ** -14


def branch_count(dut):
    return len(dut.dac_valid)


def capture_gain(coefficients, accum):
    """Linear gain sum(c_t h[t]) / Ex of coefficients over a slot's capture, in float64."""
    h = np.array([complex(re, im) for re, im in accum.gain_corr[:len(coefficients)]])
    c = np.array([complex(float(re), float(im)) for re, im in coefficients])
    return complex(np.dot(c, h) / accum.x_energy)


async def check_accepted_slot(top, branch, readback, previous, current):
    """Rebuild an accepted slot from its held capture and compare it with the readback and lstsq."""
    failures = []
    buffer = await top.held_buffer(branch)
    if buffer is None:
        return [f"branch {branch}: no held buffer after an accepted slot"], None
    x, y = await top.read_capture(buffer, top.capture_length)
    await top.free(buffer)

    # Align with the branch's held lag, which the first accepted slot sets
    held = getattr(top, "held_delays", {}).get(branch)
    rebuilt = rebuild(x, y, replace(top.settings, held_delay=held), engine.default_lags(), previous)
    top.last_slot = rebuilt
    aligned = rebuilt.aligned
    if held is None and aligned.outcome == engine.OUTCOME_OK:
        top.held_delays = {**getattr(top, "held_delays", {}), branch: aligned.delay_eighths}
    if aligned.outcome != engine.OUTCOME_OK or rebuilt.result.outcome != engine.OUTCOME_OK:
        return [f"branch {branch}: the model refuses the captured slot (alignment "
                f"{OUTCOMES[aligned.outcome]}, solve {rebuilt.result and OUTCOMES[rebuilt.result.outcome]})"], None

    # Compare the readback with the model
    top.log.info(f"branch {branch}: delay {aligned.delay_eighths / 8} samples (expected about "
                 f"{EXPECTED_LAG}), shift {aligned.shift}, Ex {rebuilt.accum.x_energy}, "
                 f"Ee {rebuilt.accum.e_energy}")
    expected = {"delay": aligned.delay_eighths, "inverse gain": tuple(fp32.to_bits(g) for g in aligned.inv_gain),
                "Ex": rebuilt.accum.x_energy, "Ee": rebuilt.accum.e_energy,
                "normalized error": rebuilt.result.normalized_error}
    seen = {"delay": readback.delay_eighths, "inverse gain": readback.inv_gain, "Ex": readback.x_energy,
            "Ee": readback.e_energy, "normalized error": readback.nerr}
    for name in expected:
        if expected[name] != seen[name]:
            failures.append(f"branch {branch}: {name} reads {seen[name]}, model {expected[name]}")

    # Compare the committed coefficients bit for bit
    words = [fp32.cbits(value) for value in current]
    model = [rebuilt.workspace[engine.WS_COEF + t] for t in range(len(current))]
    wrong = [t for t in range(len(current)) if words[t] != model[t]]
    if wrong:
        failures.append(f"branch {branch}: {len(wrong)} of {len(current)} coefficients differ from the "
                        f"model, first term {wrong[0]}: 0x{words[wrong[0]]:016x} against 0x{model[wrong[0]]:016x}")

    # Check the linear gain hold over the capture
    gain = capture_gain(current, rebuilt.accum)
    target = top.settings.gain
    top.log.info(f"branch {branch}: linear gain over the capture {gain:.7f}, programmed {target}")
    if abs(gain - target) > GAIN_ROUNDING * abs(target):
        failures.append(f"branch {branch}: linear gain over the capture {gain:.7f}, programmed {target}")

    check = check_step(current, previous, rebuilt, top.settings)
    top.log.info(f"branch {branch}: {check}")
    if check.ratio > 1.0:
        failures.append(f"branch {branch}: {check}")
    return failures, check


async def adapt_once(top, branch, basis_count, max_slots=6):
    """Enable adaptation until one slot is accepted, check it against lstsq and return the failures."""
    slot_length = top.slot_length
    cur = await top.current_half(branch)
    previous = await top.read_coefficients(branch, basis_count)
    _, count = await top.outcome(branch)
    await top.enable(branch)
    for _ in range(max_slots):
        readback = await top.wait_outcome(branch, count, timeout=2 * slot_length + 20000)
        count = readback.count
        top.log.info(f"branch {branch}: slot outcome {OUTCOMES[readback.code]}")
        if readback.code == engine.OUTCOME_OK:
            break
        buffer = await top.held_buffer(branch)
        if buffer is not None:
            await top.free(buffer)
    else:
        await top.enable(branch, False)
        return [f"branch {branch}: no accepted slot in {max_slots} slots"], None
    await top.enable(branch, False)
    await top.wait_current_half(branch, cur)
    current = await top.read_coefficients(branch, basis_count)
    kept = await top.read_coefficients(branch, basis_count, previous=True)
    failures = []
    if [fp32.cbits(v) for v in kept] != [fp32.cbits(v) for v in previous]:
        failures.append(f"branch {branch}: the previous half does not hold the coefficients before the slot")
    more, check = await check_accepted_slot(top, branch, readback, previous, current)
    return failures + more, check


def sweep_test(basis_count, capture_length):
    async def run(dut):
        started = time.monotonic()
        branches = branch_count(dut)
        branch = branches - 1
        top = LoopTop(dut, branches)
        await top.start()
        top.slot_length = await top.program(basis_count=basis_count, capture_length=capture_length,
                                            lam=CHECK_LAMBDA, hold=True)
        await top.load_identity(branch)
        await top.build(branch, slot_length=BUILD_SLOT)
        failures, check = await adapt_once(top, branch, basis_count)
        dut._log.info(f"{branches} branch(es), {basis_count} terms, {capture_length} samples: "
                      f"{check if check else 'no step'}, {top.bench.clock} clocks in "
                      f"{time.monotonic() - started:.0f} s")
        assert not failures, "; ".join(failures)
    run.__name__ = run.__qualname__ = f"sweep_{basis_count}_terms_{capture_length}_samples"
    run.__doc__ = f"One accepted adaptation at {basis_count} terms and {capture_length} samples against lstsq."
    return run.__name__, cocotb.test()(run)


# Drop the loop names after use, because cocotb registers a test once per module name that holds it
for _terms, _length in ((8, 2048), (24, 2048), (40, 1024), (24, 1024), (24, 8192)):
    _name, _test = sweep_test(_terms, _length)
    globals()[_name] = _test
del _terms, _length, _name, _test


@cocotb.test()
async def slot_time_default(dut):
    """One slot at 24 terms and 8,192-sample captures ends its work within 147,456 clocks.

    A slot that is accepted records its outcome at the slot end whatever its
    work took, so the linear gain target is set to 4.0. The LUT builder then
    saturates, writes every entry and reports the diverging outcome, which
    ends the slot in the clock after its done. The slot starts at the
    pready clock of the ENG_BR_CTRL write that starts the grid.
    """
    branches = branch_count(dut)
    top = LoopTop(dut, branches)
    await top.start()
    await top.program(basis_count=24, capture_length=8192, blocks=4, lam=CHECK_LAMBDA, gain=4.0,
                      settle=1843, slot_length=SLOT_LIMIT)
    await top.load_identity(0)
    await top.write_engine("ENG_SLOT_LEN", 8192)
    await top.build(0)
    await ClockCycles(dut.clk, 8192)
    await top.write_engine("ENG_SLOT_LEN", SLOT_LIMIT)
    event = top.value("EVT_ENG_OUTCOME_MASK")
    await top.write(top.value("BRANCH_BASE", 0) + top.value("BR_EVT_FLAG"), 0xFFFFFFFF, "BR_EVT_FLAG")
    await top.write(top.value("BRANCH_BASE", 0) + top.value("BR_EVT_ENABLE"), event, "BR_EVT_ENABLE")

    # Start the grid and time the slot
    _, count = await top.outcome(0)
    await top.enable(0)
    start = top.apb.completed
    while True:
        await dut.irq.value_change
        if (resolved(dut.irq.value) or 0) & 1:
            break
    outcome_clock = top.bench.clock + 1 - OUTCOME_TO_IRQ
    await top.enable(0, False)
    readback = await top.wait_outcome(0, count, timeout=1000)
    strobes = [clock - start for clock, _ in top.bench.switch.strobes if clock >= start]
    clocks = outcome_clock - start
    dut._log.info(f"slot work at 24 terms and 8192 samples: {clocks} clocks from the slot start to the "
                  f"outcome record ({OUTCOMES[readback.code]}), switch strobe {strobes[:1]} clocks after "
                  f"the start, normalized error 0x{readback.nerr:08x}")
    assert readback.code == engine.OUTCOME_DIVERGING, f"outcome {OUTCOMES[readback.code]}, not the builder's"
    assert readback.nerr != 0, "the solve did not run"
    assert clocks <= SLOT_LIMIT, f"{clocks} clocks"


async def watch_loop(dut, clocks):
    """dac_data and obs_data of every clock as the DUT takes them."""
    dac, obs = [], []
    for _ in range(clocks):
        await FallingEdge(dut.clk)
        await ReadOnly()
        dac.append(int(dut.dac_data.value))
        obs.append(int(dut.obs_data.value))
    return dac, obs


@cocotb.test()
async def engine_idle(dut):
    """With adaptation disabled the loop runs, the switch is never strobed and no branch is owned."""
    started = time.monotonic()
    branches = branch_count(dut)
    top = LoopTop(dut, branches)
    await top.start()
    await ClockCycles(dut.clk, 2000)
    for branch in range(branches):
        dac = await top.bench.record(branch, ACLR_SAMPLES)
        measured = measure_aclr(dac, top.amplifiers[branch])
        rms = float(np.sqrt(np.mean(np.abs(dac) ** 2)))
        dut._log.info(f"branch {branch}: bypass, DAC RMS {rms:.0f}, {measured}")
        assert abs(20 * np.log10(rms / CARRIER_RMS)) < 1.0, f"branch {branch}: DAC RMS {rms:.0f}"

    # Find the loop delay from dac_data to obs_data of branch 0
    dac_words, obs_words = await watch_loop(dut, 2048)
    i, q = unpack_words(dac_words, 2 * branches)
    x = (i[:, :2] + 1j * q[:, :2]).reshape(-1)
    i, q = unpack_words(obs_words, 2)
    y = (i + 1j * q).reshape(-1)
    delay = top.bench.loop_delay()
    settings = engine.Settings(lag_first=int(delay) - 8, lag_blocks=1)
    aligned = engine.align(x, y, settings)
    gain = abs(aligned.correlation) / max(aligned.x_energy, 1)
    dut._log.info(f"loop delay {aligned.delay_eighths / 8} samples (lag {aligned.lag}), stated "
                  f"{delay}, gain {gain:.3f}")
    assert aligned.outcome == engine.OUTCOME_OK and abs(aligned.lag - delay) <= 0.5 + 1 / 8, \
        f"loop delay: outcome {OUTCOMES[aligned.outcome]}, lag {aligned.lag}"

    clocks = top.bench.clock
    dut._log.info(f"{clocks} clocks in {time.monotonic() - started:.1f} s")
    for branch in range(branches):
        status = await top.read(top.value("BRANCH_BASE", branch) + top.value("BR_STATUS"), "BR_STATUS")
        underflows = await top.read(top.value("BRANCH_BASE", branch) + top.value("BR_CNT_UNDERFLOW", 0),
                                    "BR_CNT_UNDERFLOW")
        assert not status & top.value("BR_STATUS_ENGINE_OWN_MASK"), f"branch {branch} owned by the engine"
        assert underflows == 0, f"branch {branch}: {underflows} underflows of carrier 0"
    assert not top.bench.switch.strobes, f"switch strobed at {top.bench.switch.strobes}"


# Gain drift of review finding S4, on one branch
DRIFT = 1.1 * np.exp(0.3j)
DRIFT_BRANCH = 0
CONVERGE_ADAPTATIONS = 3
RESTORE_ADAPTATIONS = 2

# Allow the linear gain over a record to stray from the gain over the capture, because the
# predistorter's nonlinear part correlates differently with each stretch of the signal. The model
# loop strays by up to 0.003 over 40,000 samples.
RECORD_GAIN_SPREAD = 0.01

# Start recordings in the middle of a chunk, because a recording begins at the chunk boundary,
# and late enough that a table swapped just before is in the whole record
RECORD_PHASE = 16
RECORD_LEAD = 100


@dataclass
class GainState:
    label: str
    gain: complex
    model_gain: complex
    aclr: object

    def __str__(self):
        model = "no model" if self.model_gain is None else \
            f"model {abs(self.model_gain):.5f} at {np.angle(self.model_gain):+.5f} rad"
        return f"{self.label}: linear gain {abs(self.gain):.5f} at {np.angle(self.gain):+.5f} rad ({model}), {self.aclr}"


async def record_in_phase(top, branch):
    """DAC samples of one branch from the same point of the periodic carrier waveform every time."""
    wait = (RECORD_PHASE - top.bench.clock) % LOOP_SLOT
    await ClockCycles(top.dut.clk, wait if wait >= RECORD_LEAD else wait + LOOP_SLOT)
    return await top.bench.record(branch, ACLR_SAMPLES)


def record_gain(output, reference):
    return complex(np.vdot(reference, output) / np.vdot(reference, reference))


async def gain_state(top, branch, reference, label, limit=None):
    """Linear gain of the DAC output against the identity record, and the model's gain from the window.

    The model needs the node limit of the table in use, so it is left out when the limit is unknown.
    """
    output = await record_in_phase(top, branch)
    model_gain = None
    if limit is not None:
        coefficients = await top.read_coefficients(branch, LOOP_BASIS_COUNT)
        entries, _ = engine.build_luts(coefficients, top.settings.basis, LOOP_BASIS_COUNT, limit=limit)
        model, _ = dpd.actuate(reference, entries[..., 0] + 1j * entries[..., 1], engine.default_lags())
        model_gain = record_gain(model[3:], reference[3:])
    state = GainState(label, record_gain(output[3:], reference[3:]), model_gain,
                      measure_aclr(output, top.amplifiers[branch]))
    top.log.info(f"branch {branch}: {state}")
    return state


async def release(top, branch, timeout=4 * LOOP_SLOT):
    """Wait until the engine no longer owns the branch and a last commit has landed."""
    address = top.value("BRANCH_BASE", branch) + top.value("BR_STATUS")
    start = top.bench.clock
    while await top.read(address, "BR_STATUS") & top.value("BR_STATUS_ENGINE_OWN_MASK"):
        assert top.bench.clock - start < timeout, f"branch {branch}: still owned after {timeout} clocks"
        await ClockCycles(top.dut.clk, POLL_CLOCKS)
    await ClockCycles(top.dut.clk, 200)


@cocotb.test()
async def gain_drift(dut):
    """Coefficients scaled by 1.1 and rotated by 0.3 rad return to the programmed linear gain."""
    started = time.monotonic()
    branch = DRIFT_BRANCH
    top = LoopTop(dut, branch_count(dut), period=LOOP_PERIOD)
    await top.start()
    top.slot_length = await top.program(basis_count=LOOP_BASIS_COUNT, capture_length=2048, lam=0.0,
                                        slot_length=LOOP_SLOT)
    target = top.settings.gain
    await top.load_identity(branch)
    await top.build(branch)

    # Record the DPD input through the identity table
    reference = await record_in_phase(top, branch)
    first = measure_aclr(reference, top.amplifiers[branch])
    dut._log.info(f"branch {branch}: identity coefficients, {first}")

    # Converge from identity
    _, count = await top.outcome(branch)
    await top.enable(branch)
    accepted = slots = 0
    while accepted < CONVERGE_ADAPTATIONS and slots < MAX_SLOTS:
        readback = await top.wait_outcome(branch, count, timeout=2 * top.slot_length + 20000)
        count = readback.count
        slots += 1
        accepted += readback.code == engine.OUTCOME_OK
        dut._log.info(f"branch {branch} slot {slots}: {OUTCOMES[readback.code]}, {accepted} accepted")
    await top.enable(branch, False)
    assert accepted == CONVERGE_ADAPTATIONS, f"branch {branch}: {accepted} adaptations in {slots} slots"
    await release(top, branch)
    states = [await gain_state(top, branch, reference, "converged")]

    # Scale and rotate every coefficient, then build
    for t, (re, im) in enumerate(await top.read_coefficients(branch, LOOP_BASIS_COUNT)):
        value = complex(float(re), float(im)) * DRIFT
        await top.write(top.coef_address(branch, t, 0), fp32.to_bits(np.float32(value.real)), "coefficient")
        await top.write(top.coef_address(branch, t, 1), fp32.to_bits(np.float32(value.imag)), "coefficient")
    await top.build(branch)
    drifted = await gain_state(top, branch, reference, "scaled and rotated", limit=63)
    states.append(drifted)
    ratio = drifted.gain / states[0].gain
    dut._log.info(f"branch {branch}: gain moved by {abs(ratio):.5f} at {np.angle(ratio):+.5f} rad")

    # Adapt from the drifted table, checking every accepted slot on its held capture
    await top.write_engine("ENG_CAP_HOLD", 1)
    failures = []
    for adaptation in range(RESTORE_ADAPTATIONS):
        top.last_slot = None
        more, _ = await adapt_once(top, branch, LOOP_BASIS_COUNT)
        failures += more
        rebuilt = top.last_slot
        limit = None if rebuilt is None or rebuilt.accum is None else \
            engine.node_limit(engine.OP_SOLVE, rebuilt.accum.peak_node, None)
        states.append(await gain_state(top, branch, reference, f"adaptation {adaptation + 1} after the drift",
                                       limit=limit))
        buffer = await top.held_buffer(branch)
        if buffer is not None:
            failures.append(f"adaptation {adaptation + 1} after the drift left buffer {buffer} held")
            await top.free(buffer)

    # Compare the gains and the ACLR
    dut._log.info(f"branch {branch}: ACLR {first.worst_db:.1f} dBc with identity, then "
                  f"{', '.join(f'{s.aclr.worst_db:.1f}' for s in states)} dBc, {top.bench.clock} clocks in "
                  f"{time.monotonic() - started:.0f} s")
    for state in states:
        if state.model_gain is not None and abs(state.gain - state.model_gain) > GAIN_ROUNDING:
            failures.append(f"{state.label}: DAC gain {state.gain:.6f} against the model's {state.model_gain:.6f}")
    for state in states[:1] + states[2:]:
        if abs(state.gain - target) > RECORD_GAIN_SPREAD:
            failures.append(f"{state.label}: linear gain {state.gain:.5f}, programmed {target}")
    if abs(ratio - DRIFT) > RECORD_GAIN_SPREAD:
        failures.append(f"the scaled table moved the gain by {ratio:.5f}, not {DRIFT:.5f}")
    improvement = first.worst_db - states[-1].aclr.worst_db
    if improvement < ACLR_GAIN_DB:
        failures.append(f"ACLR lowered by {improvement:.1f} dB after the drift")
    assert not failures, "; ".join(failures)
