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
    """Solver followed by the LUT builder and the commit of the slot's node limit."""

    beyond = 0
    limit = 63
    table = None

    def solve(self, branch, settings, accum, workspace):
        result = super().solve(branch, settings, accum, workspace)
        if result.outcome != engine.OUTCOME_OK:
            return result

        # Build with the slot's limit, and count the slots that every node would refuse
        coefficients = [fp32.from_cbits(workspace[engine.WS_COEF + t]) for t in range(settings.basis_count)]
        self.limit = engine.node_limit(engine.OP_SOLVE, accum.peak_node, None)
        self.table, saturated = engine.build_luts(coefficients, settings.basis, settings.basis_count,
                                                  limit=self.limit)
        if saturated:
            result.outcome = engine.OUTCOME_DIVERGING
            result.stage = f"LUT saturation with node limit {self.limit}"
            self.last = None
        elif engine.build_luts(coefficients, settings.basis, settings.basis_count)[1]:
            result.stage = f"saturation above node limit {self.limit} only"
            self.beyond += 1
        return result

    def commit(self, branch, settings, workspace):
        return super().commit(branch, settings, workspace, limit=self.limit)


class HeldLoop(ModelLoop):
    """Model loop with the builder, whose actuator reads the tables with their node limit."""

    def __post_init__(self):
        super().__post_init__()
        solver = BuildingSolver(branches=1, max_basis=self.basis_count)
        solver.branches = self.solver.branches
        self.solver = solver

    def dac(self, count=40000):
        state = self.solver.branches[0]
        entries, _ = engine.build_luts(state.coefficients(self.basis_count), self.settings.basis, self.basis_count,
                                       limit=state.limit)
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
    """A build after a solve uses K + 13 up to 63, and any other build the stored limit."""
    assert engine.node_limit(engine.OP_SOLVE, 0, 63) == 13
    assert engine.node_limit(engine.OP_SOLVE, 30, 63) == 43
    assert engine.node_limit(engine.OP_SOLVE, 50, 63) == 63
    assert engine.node_limit(engine.OP_SOLVE, 49, 63) == 62
    assert engine.node_limit(engine.OP_SOLVE, 63, 12) == 63
    assert engine.node_limit(engine.OP_LOAD, 0, 40) == 40


@pytest.mark.parametrize("limit", [20, 51, 52, 53, 63])
def test_nodes_above_limit_hold(limit):
    """Nodes above the limit repeat the entry of the limit, and only a saturated held entry refuses."""
    entries, saturated = engine.build_luts(RAMP_COEFFICIENTS, RAMP_BASIS, 2, limit=limit)
    expected = [min(ramp_entry(min(node, limit)), 131071) for node in range(64)]
    print(f"limit {limit}: node 63 holds {entries[0, 63, 0]}, saturated {saturated}")
    assert entries[0, :, 0].tolist() == expected
    assert not entries[0, :, 1].any() and not entries[1:].any()
    assert saturated == (ramp_entry(limit) > 131071)


def test_store_keeps_limit():
    """A commit keeps the slot's limit with its half, a rollback returns to the other, a host write sets 63."""
    loop = HeldLoop(branch=STRONGEST_BRANCH)
    state = loop.solver.branches[0]
    assert state.limit == 63
    limits = []
    while len(limits) < 2:
        if loop.slot().outcome == engine.OUTCOME_OK:
            limits.append(loop.solver.limit)
            print(f"slot {len(loop.slots)} committed with node limit {state.limit}")
            assert state.limit == loop.solver.limit

            # Rebuild the committed coefficients as a software build would
            entries, _ = engine.build_luts(state.coefficients(loop.basis_count), loop.settings.basis,
                                           loop.basis_count, limit=engine.node_limit(engine.OP_LOAD, 0, state.limit))
            assert np.array_equal(entries, loop.solver.table)
    loop.solver.rollback_op(0)
    assert state.limit == limits[0]
    loop.solver.host_write(0, 0, 0, 0, fp32.to_bits(np.float32(1.0)))
    assert state.limit == 63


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
        print(f"slot {len(loop.slots)}: {engine.OUTCOME_NAMES[slot.outcome]} {slot.stage}, node limit "
              f"{loop.solver.limit}, before it {slot.aclr}")
    first = loop.slots[0].aclr
    last = measure_aclr(loop.dac(), loop.amplifier)
    print(f"{accepted} accepted in {len(loop.slots)} slots ({loop.solver.beyond} saturated above the limit "
          f"only), {first} with identity, then {last}")
    return accepted, first, last


def test_model_loop_strongest_pa():
    """The model loop adapts ten times on the strongest PA and lowers the ACLR by 20 dB."""
    loop = HeldLoop(branch=STRONGEST_BRANCH)
    accepted, first, last = adapt(loop)
    assert loop.solver.beyond, "no table saturated above its limit, so the limit was not exercised"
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
