"""LUT node limit in the engine model"""

import numpy as np
import pytest

from model import dpd, engine, fp32
from loop_model import CARRIER_RATE, CARRIER_RMS, CHANNEL_BANDWIDTH, ModelLoop, measure_aclr
from tb.loop import band_limited

# LUT 0 of 1 + 1.5 |x|^2 passes the entry range between nodes 52 and 53
RAMP_BASIS = [(0, 0), (0, 2)]
RAMP_COEFFICIENTS = [(np.float32(1.0), np.float32(0.0)), (np.float32(1.5), np.float32(0.0))]

STRONGEST_BRANCH = 3
ADAPTATIONS = 10
MAX_SLOTS = 16
ACLR_GAIN_DB = 20.0

# Carrier waveform of the top-level closed loop, one slot long, and a capture whose peak node lies 11
# nodes below the peak node of the waveform on branch 0
TOP_PERIOD = 6 * 8192
TOP_SEED = 11
FIXED_START = 1000


def ramp_entry(node):
    """Real part of LUT 0 of the ramp at a node, unclamped, in float64."""
    return round((1.0 + 1.5 * (node / 64) ** 2) * 65536)


class BuildingSolver(engine.Solver):
    """Solver followed by the LUT builder and the commit of the slot's fit node and held nodes."""

    beyond = 0
    fit = 63
    limit = 63
    clamped = 0
    held = None
    table = None

    def solve(self, branch, settings, accum, workspace):
        result = super().solve(branch, settings, accum, workspace)
        if result.outcome != engine.OUTCOME_OK:
            return result

        # Build with the slot's fit node, and count the slots whose polynomial passes the range above it
        coefficients = [fp32.from_cbits(workspace[engine.WS_COEF + t]) for t in range(settings.basis_count)]
        self.fit = engine.fit_node(engine.OP_SOLVE, accum.peak_node, None)
        build = engine.build_table(coefficients, settings.basis, settings.basis_count, fit=self.fit,
                                   held_in=self.branches[branch].held)
        self.limit, self.table, self.clamped, self.held = build.limit, build.entries, build.clamped, build.held
        if build.outcome != engine.OUTCOME_OK:
            result.outcome = build.outcome
            result.stage = f"LUT entry clamped at or below fit node {self.fit} and below its held node"
            result.builder = True
            self.last = None
        elif engine.build_table(coefficients, settings.basis, settings.basis_count, fit=self.fit, limit=63).clamped:
            result.stage = f"polynomial past the range above node limit {self.limit}"
            self.beyond += 1
        return result

    def commit(self, branch, settings, workspace):
        return super().commit(branch, settings, workspace, fit=self.fit, held=self.held)


class HeldLoop(ModelLoop):
    """Model loop with the builder, whose actuator reads the tables with their fit node."""

    def __post_init__(self):
        super().__post_init__()
        solver = BuildingSolver(branches=1, max_basis=self.basis_count)
        solver.branches = self.solver.branches
        self.solver = solver

    def dac(self, count=40000):
        state = self.solver.branches[0]
        entries = engine.build_table(state.coefficients(self.basis_count), self.settings.basis, self.basis_count,
                                     fit=state.fit).entries
        u, _ = dpd.actuate(self.x[:count], entries[..., 0] + 1j * entries[..., 1], engine.default_lags())
        return u


def test_peak_node_of_stream():
    """K is the largest amplitude >> 9 over every stream sample, the three lag-line fills included."""
    rng = np.random.default_rng(7)
    stream = np.round(rng.standard_normal(1024) * 1000) + 1j * np.round(rng.standard_normal(1024) * 1000)
    e = np.zeros(1024, dtype=complex)
    for position, peak, node in ((500, 20000 + 0j, 20000 >> 9), (1, 0 + 15000j, 15000 >> 9),
                                 (800, 32767 + 32767j, 63)):
        x = stream.copy()
        x[position] = peak
        result = engine.accumulate(x, e, engine.default_basis(), 4, engine.default_lags())
        print(f"peak {peak} at stream sample {position}: K {result.peak_node}, expected {node}")
        assert result.peak_node == node


def test_limit_of_operation():
    """A build after a solve fits up to K + 1 and holds above K + 13, any other build uses the stored fit."""
    assert engine.fit_node(engine.OP_SOLVE, 30, 63) == 31
    assert engine.fit_node(engine.OP_SOLVE, 63, 12) == 63
    assert engine.fit_node(engine.OP_LOAD, 0, 40) == 40
    assert engine.node_limit(engine.OP_SOLVE, 0, 63) == 13
    assert engine.node_limit(engine.OP_SOLVE, 30, 63) == 43
    assert engine.node_limit(engine.OP_SOLVE, 50, 63) == 63
    assert engine.node_limit(engine.OP_SOLVE, 49, 63) == 62
    assert engine.node_limit(engine.OP_SOLVE, 63, 12) == 63
    assert engine.node_limit(engine.OP_LOAD, 0, 40) == 52


@pytest.mark.parametrize("fit", [8, 39, 40, 41, 51, 52, 53, 63])
def test_nodes_above_fit(fit):
    """Nodes up to L follow the ramp, clamped above 131071, and only a clamp at or below F refuses."""
    build = engine.build_table(RAMP_COEFFICIENTS, RAMP_BASIS, 2, fit=fit)
    limit = min(fit + 12, 63)
    expected = [min(ramp_entry(min(node, limit)), 131071) for node in range(64)]
    clamped = sum(ramp_entry(min(node, limit)) > 131071 for node in range(64))
    print(f"fit {fit}, limit {build.limit}: node 63 holds {build.entries[0, 63, 0]}, "
          f"{build.clamped} clamped, {engine.OUTCOME_NAMES[build.outcome]}")
    assert build.limit == limit
    assert build.entries[0, :, 0].tolist() == expected
    assert not build.entries[0, :, 1].any() and not build.entries[1:].any()
    assert build.clamped == clamped
    assert (build.outcome == engine.OUTCOME_DIVERGING) == (ramp_entry(fit) > 131071)


@pytest.mark.parametrize("phase", [0.3, 1.9, -2.9])
def test_clamp_keeps_phase(phase):
    """Entries of 1 + 10 |x|^2 past the range above F = 10 keep their phase, and their copies above L count."""
    rotation = np.exp(1j * phase)
    coefficients = [(np.float32(rotation.real), np.float32(rotation.imag)),
                    (np.float32(10 * rotation.real), np.float32(10 * rotation.imag))]
    build = engine.build_table(coefficients, RAMP_BASIS, 2, fit=10)
    clamped = []
    for node in range(23):
        value = rotation * (1.0 + 10 * (node / 64) ** 2) * 65536
        entry = complex(*build.entries[0, node])
        if max(abs(value.real), abs(value.imag)) < 131071:
            assert abs(entry - value) < 2, f"node {node}: {entry}, expected {value}"
        else:
            clamped.append(node)
            print(f"node {node}: {entry}, phase error {np.angle(entry / rotation):.2e}")
            assert max(abs(entry.real), abs(entry.imag)) in (131070, 131071)
            assert abs(np.angle(entry / rotation)) < 2e-5
    assert clamped and clamped[-1] == 22
    assert (build.entries[:, 23:] == build.entries[:, 22:23]).all()
    assert build.outcome == engine.OUTCOME_OK and build.clamped == len(clamped) + 41


def test_invalid_entry_refuses():
    """NaN at node 0 and infinity above it are written as zero, uncounted, and refuse the build."""
    coefficients = [(np.float32(1.0), np.float32(0.0)), (np.float32(np.inf), np.float32(0.0))]
    build = engine.build_table(coefficients, RAMP_BASIS, 2, fit=0)
    print(f"node 0 {build.entries[0, 0]}, node 1 {build.entries[0, 1]}, {engine.OUTCOME_NAMES[build.outcome]}")
    assert not build.entries.any()
    assert build.outcome == engine.OUTCOME_DIVERGING and build.clamped == 0


def test_store_keeps_fit():
    """A commit keeps the slot's fit node with its half, a rollback returns to the other, a host write sets 63."""
    loop = HeldLoop(branch=STRONGEST_BRANCH)
    state = loop.solver.branches[0]
    assert state.fit == 63
    fits = []
    while len(fits) < 2:
        if loop.slot().outcome == engine.OUTCOME_OK:
            fits.append(loop.solver.fit)
            print(f"slot {len(loop.slots)} committed with fit node {state.fit}")
            assert state.fit == loop.solver.fit

            # Rebuild the committed coefficients as a software build would
            build = engine.build_table(state.coefficients(loop.basis_count), loop.settings.basis,
                                       loop.basis_count, fit=engine.fit_node(engine.OP_LOAD, 0, state.fit))
            assert np.array_equal(build.entries, loop.solver.table)
    loop.solver.rollback_op(0)
    assert state.fit == fits[0]
    loop.solver.host_write(0, 0, 0, 0, fp32.to_bits(np.float32(1.0)))
    assert state.fit == 63


class FixedStart:
    """Stand-in for the loop's generator that starts every capture at the same sample."""

    def __init__(self, start):
        self.start = start

    def integers(self, low, high):
        return self.start


def adapt(loop):
    """Adapt until ten slots are accepted and return the count and the ACLR before and after."""
    accepted = 0
    while accepted < ADAPTATIONS and len(loop.slots) < MAX_SLOTS:
        slot = loop.slot()
        accepted += slot.outcome == engine.OUTCOME_OK
        print(f"slot {len(loop.slots)}: {engine.OUTCOME_NAMES[slot.outcome]} {slot.stage}, fit node "
              f"{loop.solver.fit}, node limit {loop.solver.limit}, {loop.solver.clamped} clamped, before it {slot.aclr}")
    first = loop.slots[0].aclr
    last = measure_aclr(loop.dac(), loop.amplifier)
    print(f"{accepted} accepted in {len(loop.slots)} slots ({loop.solver.beyond} past the range above the limit), "
          f"{first} with identity, then {last}")
    return accepted, first, last


def test_model_loop_strongest_pa():
    """The model loop adapts ten times on the strongest PA and lowers the ACLR by 20 dB."""
    loop = HeldLoop(branch=STRONGEST_BRANCH)
    accepted, first, last = adapt(loop)
    assert loop.solver.beyond, "no polynomial passed the range above its limit, so the hold was not exercised"
    assert accepted == ADAPTATIONS
    assert first.worst_db - last.worst_db >= ACLR_GAIN_DB


@pytest.mark.parametrize("branch", range(4))
def test_model_loop_same_capture(branch):
    """With the same capture in every slot, ten adaptations lower the ACLR of every branch by 20 dB."""
    loop = HeldLoop(branch=branch)

    # Repeat the top level's waveform and capture the same samples in every slot
    loop.x = band_limited(TOP_PERIOD, CHANNEL_BANDWIDTH, CARRIER_RMS, CARRIER_RATE * 6, TOP_SEED + branch)
    loop.rng = FixedStart(FIXED_START)
    capture = loop.x[FIXED_START + 3:FIXED_START + 2048]
    print(f"branch {branch}: capture peak node {int(np.abs(capture).max()) >> 9}, waveform peak node "
          f"{int(np.abs(loop.x[:40000]).max()) >> 9}")

    accepted, first, last = adapt(loop)
    assert accepted == ADAPTATIONS
    assert first.worst_db - last.worst_db >= ACLR_GAIN_DB
