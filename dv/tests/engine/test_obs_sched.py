"""Observation scheduler against the reference model."""

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from model.sched import MAX_BRANCHES, Scheduler

WEIGHT_W = 4
LATENCY = 2
SHARE_SLOTS = 64
LONG_SLOTS = 512
SHARE_TOLERANCE = 0.05

# Weight sets of the specification's share table, with their long-run shares
SHARE_CASES = [
    ((15, 1, 1, 1), 4, (0.25, 0.25, 0.25, 0.25)),
    ((15, 15, 1, 1), 4, (0.25, 0.25, 0.25, 0.25)),
    ((15, 1, 1, 1), 8, (0.625, 0.125, 0.125, 0.125)),
    ((15, 15, 1, 1), 8, (0.375, 0.375, 0.125, 0.125)),
    ((4, 0, 0, 12), 8, (0.125, 0.125, 0.125, 0.625)),
    ((2, 1, 1), 4, (0.5, 0.25, 0.25)),
    ((4, 2, 1, 1), 8, (0.5, 0.25, 0.125, 0.125)),
    ((1, 1, 1, 1), 4, (0.25, 0.25, 0.25, 0.25)),
    ((7, 7, 7), 4, (1 / 3, 1 / 3, 1 / 3)),
    ((3, 3), 4, (0.5, 0.5)),
]


def model_grant(model, request, weights, bound):
    """Granted branch of the reference model, or None."""
    grant = model.decide(request, list(weights), bound)
    return None if grant is None else grant.branch


class Waits:
    """Decisions each branch has waited, counted apart from the model."""

    def __init__(self, branches):
        self.wait = [0] * branches
        self.armed = True
        self.bound = 0
        self.longest = 0

    def check(self, request, bound, granted):
        limit = max(bound, 1)
        requesting = [i for i in range(len(self.wait)) if request >> i & 1]
        if not requesting:
            self.armed = True
        elif len(requesting) > limit or limit < self.bound:
            self.armed = False
        self.bound = limit
        for i in range(len(self.wait)):
            if i not in requesting or i == granted:
                self.wait[i] = 0
            else:
                self.wait[i] += 1
                if self.armed:
                    self.longest = max(self.longest, self.wait[i])
                    assert self.wait[i] < limit, f"branch {i} waited {self.wait[i]} decisions at bound {limit}"


def pack_weight(weights):
    word = 0
    for i, weight in enumerate(weights):
        word |= (weight & ((1 << WEIGHT_W) - 1)) << (WEIGHT_W * i)
    return word


class Bench:
    def __init__(self, dut):
        self.dut = dut
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())

    async def reset(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.decide.value = 0
        dut.request.value = 0
        dut.weight.value = 0
        dut.bound.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.branches = int(dut.branch_count.value)
        self.model = Scheduler(num_branches=self.branches)

    async def decide(self, request, weights, bound, gap=0):
        """Decide once, check the answer against the model and return the grant."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.decide.value = 1
        dut.request.value = request
        dut.weight.value = pack_weight(weights)
        dut.bound.value = bound
        await FallingEdge(dut.clk)
        dut.decide.value = 0
        dut.request.value = random.getrandbits(MAX_BRANCHES)
        dut.weight.value = random.getrandbits(MAX_BRANCHES * WEIGHT_W)
        dut.bound.value = random.getrandbits(WEIGHT_W)

        # Expect the answer after the second edge
        for edge in range(1, LATENCY + 1):
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid = int(dut.rsp_valid.value)
            assert valid == (edge == LATENCY), f"rsp.valid {valid} at edge {edge} after the decide"
        expected = model_grant(self.model, request & ((1 << self.branches) - 1), weights, bound)
        grant = int(dut.rsp_grant.value)
        branch = int(dut.rsp_branch.value)
        assert grant == (expected is not None), f"grant {grant}, model {expected}"
        assert branch == (expected or 0), f"branch {branch}, model {expected}"
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.rsp_valid.value), "rsp.valid longer than one clock"
        if gap:
            await ClockCycles(dut.clk, gap)
        return expected


@cocotb.test()
async def clock_before_reset(dut):
    """Clock edges from a random start before any reset, then decisions from reset against the model."""
    assert get_sim_time() == 0, "the test must start the simulation"

    # Start with reset high and the state of a decision granting two branches
    sched = dut.u_dut
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(1)
    dut.decide.value = 0
    sched.decide_rank.value = Immediate(1)
    sched.request_rank.value = Immediate(0b0011)
    sched.deadline_pick_rank.value = Immediate(0b0011)
    sched.override_rank.value = Immediate(1)
    await Timer(1, unit="ns")
    bench = Bench(dut)
    await ClockCycles(dut.clk, 2)
    dut._log.info("two clock edges before reset")

    await bench.reset()
    for _ in range(4):
        await bench.decide(0b1111, [15, 1, 1, 1], 8)
    dut._log.info("decisions after the reset match a model started from reset")


@cocotb.test()
async def shares(dut):
    """The share table sets against the model, with shares over the first 64 and over 512 decisions."""
    bench = Bench(dut)
    worst = {"first": 0.0, "long": 0.0}
    for weights, bound, target in SHARE_CASES:
        await bench.reset()
        request = (1 << len(weights)) - 1
        padded = list(weights) + [0] * (MAX_BRANCHES - len(weights))
        feasible = all(weight * bound >= sum(weights) for weight in weights)
        waits = Waits(MAX_BRANCHES)
        grants = []
        for _ in range(LONG_SLOTS):
            granted = await bench.decide(request, padded, bound)
            waits.check(request, bound, granted)
            grants.append(granted)

        # Compare the shares, over 64 decisions only where the weights can be met
        for span, count in (("first", SHARE_SLOTS), ("long", LONG_SLOTS)):
            shares = [grants[:count].count(i) / count for i in range(len(weights))]
            errors = [abs(share - goal) / goal for share, goal in zip(shares, target)]
            dut._log.info("weights %s, bound %d, %d decisions: grants %s, shares %s, largest error %.1f%%",
                          weights, bound, count, [grants[:count].count(i) for i in range(len(weights))],
                          " ".join(f"{100 * share:.1f}%" for share in shares), 100 * max(errors))
            if span == "long" or feasible:
                worst[span] = max(worst[span], *errors)
                assert max(errors) <= SHARE_TOLERANCE, \
                    f"weights {weights}, bound {bound}, {count} decisions: shares {shares}, expected {target}"
        dut._log.info("longest wait %d decisions", waits.longest)
    dut._log.info("largest share error %.1f%% over 64 decisions (weights met), %.1f%% over %d decisions",
                  100 * worst["first"], 100 * worst["long"], LONG_SLOTS)


@cocotb.test()
async def random_requests(dut):
    """Random request sets, weights and bounds, with every grant against the model and the bound checked."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(7)
    random.seed(8)
    waits = Waits(bench.branches)
    weights = [rng.randrange(16) for _ in range(MAX_BRANCHES)]
    bound = 4
    request = (1 << MAX_BRANCHES) - 1
    decisions = 0
    for phase in range(40):
        # Change the settings now and then
        if rng.random() < 0.5:
            request = rng.getrandbits(MAX_BRANCHES)
        if rng.random() < 0.3:
            weights = [rng.choice([0, 1, 1, 2, 3, 7, 15, rng.randrange(16)]) for _ in range(MAX_BRANCHES)]
        if rng.random() < 0.2:
            bound = rng.choice([0, 1, 2, 3, 4, 4, 4, 5, 8, 15])
        for _ in range(rng.randrange(1, 40)):
            masked = request & ((1 << bench.branches) - 1)
            granted = await bench.decide(request, weights, bound, gap=rng.choice([0, 0, 1, 5]))
            waits.check(masked, bound, granted)
            decisions += 1
        if phase % 10 == 9:
            dut._log.info("%d decisions matched the model, longest checked wait %d", decisions, waits.longest)


@cocotb.test()
async def reset_in_flight(dut):
    """A reset between a decide and its answer drops the answer and clears the credits and ages."""
    bench = Bench(dut)
    await bench.reset()
    weights = [15, 1, 1, 1]
    for _ in range(5):
        await bench.decide(0b1111, weights, 8)

    dut._log.info("reset one clock after a decide")
    await FallingEdge(dut.clk)
    dut.decide.value = 1
    dut.request.value = 0b1111
    await FallingEdge(dut.clk)
    dut.decide.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.rsp_valid.value), "answer after a reset"
    bench.model = Scheduler(num_branches=bench.branches)
    for _ in range(16):
        await bench.decide(0b1111, weights, 8)
    dut._log.info("decisions after the reset match a model started from reset")


@cocotb.test()
async def fast_decides(dut):
    """Decides every other clock, the fastest allowed, with the answers collected by a monitor."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(11)
    answers = []

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rsp_valid.value):
                answers.append(int(dut.rsp_branch.value) if int(dut.rsp_grant.value) else None)

    cocotb.start_soon(monitor())
    expected = []
    waits = Waits(bench.branches)
    for decision in range(200):
        request = rng.getrandbits(MAX_BRANCHES) if decision % 25 == 0 or rng.random() < 0.05 else request
        weights = [rng.randrange(16) for _ in range(MAX_BRANCHES)]
        bound = rng.choice([3, 4, 4, 6])
        await FallingEdge(dut.clk)
        dut.decide.value = 1
        dut.request.value = request
        dut.weight.value = pack_weight(weights)
        dut.bound.value = bound
        await FallingEdge(dut.clk)
        dut.decide.value = 0
        masked = request & ((1 << bench.branches) - 1)
        granted = model_grant(bench.model, masked, weights, bound)
        waits.check(masked, bound, granted)
        expected.append(granted)
    await ClockCycles(dut.clk, 4)
    assert len(answers) == len(expected), f"{len(answers)} answers to {len(expected)} decides"
    for decision, (answer, model) in enumerate(zip(answers, expected)):
        assert answer == model, f"decision {decision}: granted {answer}, model {model}"
    dut._log.info("%d decisions two clocks apart matched the model", len(answers))


@pytest.mark.parametrize("branches", [4, 1])
def test_obs_sched(branches):
    from common.sim import run
    here = Path(__file__).parent
    testcases = (["clock_before_reset", "shares", "random_requests", "fast_decides", "reset_in_flight"]
                 if branches == 4 else ["random_requests"])
    run("sdf_obs_sched_tb", "test_obs_sched", here,
        filelists=("rtl/common.f",),
        extra_sources=(here.parents[2] / "rtl" / "engine" / "sdf_obs_sched.sv", here / "sdf_obs_sched_tb.sv"),
        parameters={"NUM_BRANCHES": branches},
        build_name=f"obs-sched-{branches}", testcase=testcases)
