"""LUT builder smoke test: identity, random, clamped, held and refused builds against numpy."""

import math
import random
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from model.fp32 import recip

MAX_BASIS = 40
BUILD_BASIS = 24
CFG_MAX_BASIS = 24
WS_COEF = 940
TERMS = 12
ENTRIES = 64
WRITES = TERMS * ENTRIES * 2
BUILD_BOUND = 4800
TIMEOUT = 20000
OUTCOME_OK = 0
OUTCOME_DIVERGING = 2
LAST_NODE = ENTRIES - 1
NODE_MARGIN = 12
ENTRY_MAX = 131071
CLAMP_SCALE = np.float32(131071 / 65536)
OUTCOMES = {OUTCOME_OK: "ok", OUTCOME_DIVERGING: "diverging"}


# FP32 bit patterns
def bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def cbits(z):
    return bits(np.float32(z.real)) | (bits(np.float32(z.imag)) << 32)


def signed(word, width):
    word &= (1 << width) - 1
    return word - (1 << width) if word >> (width - 1) else word


# Struct packing, most significant field first
def pack(fields):
    word = 0
    for width, field in fields:
        word = (word << width) | (int(field) & ((1 << width) - 1))
    return word


def pack_held(nodes):
    """Held nodes of LUTs 0 to 11, LUT 0 in the low bits."""
    return pack([(7, node) for node in reversed(nodes)])


def unpack_held(word):
    return [(word >> (7 * lut)) & 0x7F for lut in range(TERMS)]


def pack_start(start=1, cancel=0):
    return pack([(1, start), (2, 0), (1, cancel), (2, 0), (1, 0), (13, 4096)])


def reset_basis():
    """Basis table after reset: four memory terms, then the envelope powers."""
    table = []
    for term in range(MAX_BASIS):
        if term < 4:
            table.append((term, 0))
        else:
            table.append(((term - 4) % 12, 1 + (term - 4) // 12))
    return table


def pack_settings(basis, basis_count):
    fields = []
    for term in reversed(range(MAX_BASIS)):
        lut, power = basis[term]
        fields.append((7, (lut << 3) | power))
    fields += [(6, basis_count), (8, 0), (4, 4), (16, 0x8000), (6, 16)]
    fields += [(32, 0)] * 5 + [(32, 0), (32, bits(1.0))]
    return pack(fields)


# Bit-true model of the build, written from the specification
TINY = 2.0 ** -126


def flushed(x):
    x = np.float32(x)
    if not np.isnan(x) and x != 0 and abs(x) < TINY:
        return np.float32(math.copysign(0.0, x))
    return x


def fmul(a, b):
    with np.errstate(all="ignore"):
        return flushed(flushed(a) * flushed(b))


def fadd(a, b):
    with np.errstate(all="ignore"):
        return flushed(flushed(a) + flushed(b))


def node_powers(last_node=LAST_NODE):
    """Powers of alpha = min(node, last_node) / 64 for every node."""
    powers = np.zeros((ENTRIES, 8), dtype=np.float32)
    for node in range(ENTRIES):
        alpha = np.float32(min(node, last_node) / 64)
        powers[node, 0] = np.float32(1.0)
        for power in range(1, 8):
            powers[node, power] = fmul(powers[node, power - 1], alpha)
    return powers


def round_scaled(value):
    """round_even(value * 2^16) of a finite FP32 value."""
    return round(float(value) * 65536.0)


def to_entry(acc_re, acc_im):
    """Entry parts, clamped and invalid flags of one sum."""
    if any(math.isnan(float(v)) or abs(float(v)) >= 2.0 ** 126 for v in (acc_re, acc_im)):
        return (0, 0), False, True
    rounded = (round_scaled(acc_re), round_scaled(acc_im))
    if all(-ENTRY_MAX - 1 <= part <= ENTRY_MAX for part in rounded):
        return rounded, False, False

    # Scale both parts by 131071 / 65536 over the larger magnitude
    factor = fmul(CLAMP_SCALE, recip(np.float32(max(abs(acc_re), abs(acc_im)))))
    parts = tuple(min(max(round_scaled(fmul(value, factor)), -ENTRY_MAX), ENTRY_MAX) for value in (acc_re, acc_im))
    return parts, True, False


def node_limit(fit):
    return min(fit + NODE_MARGIN, LAST_NODE)


def expected_build(coefs, basis, basis_count, fit=LAST_NODE, held_in=None):
    """Writes, the diverging flag, the clamped count and the held nodes of a build with nodes F and H_b."""
    held_in = held_in or [ENTRIES] * TERMS
    powers = node_powers(node_limit(fit))
    writes = []
    diverging = False
    clamped = 0
    held = []
    for lut in range(TERMS):
        terms = [t for t in range(min(basis_count, CFG_MAX_BASIS)) if basis[t][0] == lut]
        run = node_limit(fit) + 1
        for node in range(ENTRIES):
            acc_re = np.float32(0.0)
            acc_im = np.float32(0.0)
            for t in terms:
                p = powers[node, basis[t][1]]
                acc_re = fadd(acc_re, fmul(np.float32(coefs[t].real), p))
                acc_im = fadd(acc_im, fmul(np.float32(coefs[t].imag), p))
            parts, was_clamped, invalid = to_entry(acc_re, acc_im)
            clamped += was_clamped
            if not was_clamped:
                run = node_limit(fit) + 1
            elif run > node:
                run = node
            diverging |= invalid or (was_clamped and node <= fit and node < held_in[lut])
            for part in range(2):
                writes.append(((lut << 7) | (node << 1) | part, parts[part]))
        held.append(run)
    return writes, diverging, clamped, held


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.workspace = {}
        self.writes = []
        self.wait_chance = 0.0
        self.refuse_at = None
        self.rng = random.Random(5)
        dut.start.value = pack_start(start=0)
        dut.fit_node.value = LAST_NODE
        dut.held_in.value = pack_held([ENTRIES] * TERMS)
        self.fit = LAST_NODE
        self.held_in = [ENTRIES] * TERMS
        dut.settings.value = pack_settings(reset_basis(), BUILD_BASIS)
        dut.ws_rsp.value = 0
        dut.bank_rsp.value = 0
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        cocotb.start_soon(self.workspace_model())
        cocotb.start_soon(self.bank_model())

    async def reset(self):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 2)

    async def workspace_model(self):
        """Single-port workspace, read data one clock after the request."""
        pending = None
        while True:
            await FallingEdge(self.dut.clk)
            if pending is None:
                self.dut.ws_rsp.value = 0
            else:
                self.dut.ws_rsp.value = (1 << 64) | self.workspace.get(pending, 0)
            request = int(self.dut.ws_req.value)
            valid = request >> 75 & 1
            write = request >> 74 & 1
            address = request >> 64 & 0x3FF
            assert not (valid and write), "builder wrote the workspace"
            pending = address if valid else None

    async def bank_model(self):
        """Engine port: ready in the second clock of valid, or later while the bank waits."""
        respond = None
        waits = 0
        while True:
            await FallingEdge(self.dut.clk)
            if respond is not None:
                self.dut.bank_rsp.value = (1 << 33) | (respond << 32)
                respond = None
                continue
            self.dut.bank_rsp.value = 0
            request = int(self.dut.bank_req.value)
            if not request >> 49 & 1:
                waits = 0
                continue
            if waits == 0 and self.rng.random() < self.wait_chance:
                waits = self.rng.randint(1, 8)
            if waits > 0:
                waits -= 1
                continue
            assert request >> 48 & 1, "engine read on the bank port"
            address = request >> 32 & 0xFFFF
            if self.refuse_at is not None and len(self.writes) == self.refuse_at:
                respond = 1
                self.refuse_at = None
                continue
            self.writes.append((address, signed(request & 0x3FFFF, 18)))
            respond = 0

    def load(self, coefs):
        for t, z in enumerate(coefs):
            self.workspace[WS_COEF + t] = cbits(z)

    async def build(self, coefs, basis, basis_count, cancel_after=None, fit=LAST_NODE, held_in=None):
        """Run one build and return the outcome (None when cancelled) and its clocks.

        The fit node and held node are changed after the start clock,
        because the builder must take them at its start.
        """
        dut = self.dut
        self.load(coefs)
        self.writes = []
        self.fit = fit
        self.held_in = held_in or [ENTRIES] * TERMS
        dut.settings.value = pack_settings(basis, basis_count)
        dut.fit_node.value = fit
        dut.held_in.value = pack_held(self.held_in)
        await FallingEdge(dut.clk)
        dut.start.value = pack_start()
        await FallingEdge(dut.clk)
        dut.start.value = pack_start(start=0)
        dut.fit_node.value = (fit + 17) % ENTRIES
        dut.held_in.value = pack_held([(node + 29) % (ENTRIES + 1) for node in self.held_in])
        for clock in range(1, TIMEOUT):
            if cancel_after is not None and clock == cancel_after:
                dut.start.value = pack_start(start=0, cancel=1)
                await FallingEdge(dut.clk)
                dut.start.value = pack_start(start=0)
                return None, clock
            done = int(dut.done.value)
            if done >> 4 & 1:
                return done & 15, clock
            await FallingEdge(dut.clk)
        raise AssertionError(f"no done within {TIMEOUT} clocks")

    def check(self, name, coefs, basis, basis_count, outcome):
        expected, diverging, clamped, held = expected_build(coefs, basis, basis_count, self.fit, self.held_in)
        assert len(self.writes) == WRITES, f"{name}: {len(self.writes)} writes"
        for index, (got, want) in enumerate(zip(self.writes, expected)):
            assert got == want, f"{name}: write {index} is {got}, expected {want}"
        want_outcome = OUTCOME_DIVERGING if diverging else OUTCOME_OK
        assert outcome == want_outcome, f"{name}: outcome {outcome}, expected {want_outcome}"
        seen = int(self.dut.clamped.value)
        assert seen == clamped, f"{name}: {seen} entries counted as clamped, expected {clamped}"
        seen = unpack_held(int(self.dut.held_node.value))
        assert seen == held, f"{name}: held nodes {seen}, expected {held}"
        return diverging


def identity_coefs(basis):
    return [1.0 + 0j if (lut, power) == (0, 0) else 0j for lut, power in basis]


def heavy_basis():
    """Eight powers on each of the first three LUTs, the worst valid case at 24 terms."""
    return [(lut, power) for lut in range(3) for power in range(8)] + [(0, 0)] * 16


@cocotb.test()
async def builds(dut):
    """Identity, random and worst-case builds, compared entry by entry."""
    bench = Bench(dut)
    await bench.reset()
    rng = np.random.default_rng(11)
    basis = reset_basis()

    dut._log.info("identity coefficients at the reset basis")
    coefs = identity_coefs(basis)
    outcome, clocks = await bench.build(coefs, basis, BUILD_BASIS)
    bench.check("identity", coefs, basis, BUILD_BASIS, outcome)
    dut._log.info("identity: outcome %s, %d clocks from start to done against the bound of %d",
                  OUTCOMES[outcome], clocks, BUILD_BOUND)
    assert all(entry == (65536 if address < 128 and not address & 1 else 0)
               for address, entry in bench.writes), "identity table wrong"
    assert clocks <= BUILD_BOUND

    for case in range(3):
        coefs = [complex(*rng.uniform(-0.3, 0.3, 2)) for _ in range(MAX_BASIS)]
        coefs[0] += 1.0
        outcome, clocks = await bench.build(coefs, basis, BUILD_BASIS)
        bench.check(f"random {case}", coefs, basis, BUILD_BASIS, outcome)
        dut._log.info("random %d: outcome %s, %d clocks", case, OUTCOMES[outcome], clocks)
        assert outcome == OUTCOME_OK and clocks <= BUILD_BOUND

    dut._log.info("24 terms on three LUTs")
    basis = heavy_basis()
    coefs = [complex(*rng.uniform(-0.2, 0.2, 2)) for _ in range(MAX_BASIS)]
    outcome, clocks = await bench.build(coefs, basis, BUILD_BASIS)
    bench.check("heavy", coefs, basis, BUILD_BASIS, outcome)
    dut._log.info("heavy: outcome %s, %d clocks against the bound of %d",
                  OUTCOMES[outcome], clocks, BUILD_BOUND)
    assert clocks <= BUILD_BOUND

    dut._log.info("24 terms on LUT 0, which only a software build can ask for")
    basis = [(0, t % 8) for t in range(MAX_BASIS)]
    coefs = [complex(*rng.uniform(-0.1, 0.1, 2)) for _ in range(MAX_BASIS)]
    outcome, clocks = await bench.build(coefs, basis, BUILD_BASIS)
    bench.check("one LUT", coefs, basis, BUILD_BASIS, outcome)
    dut._log.info("one LUT: outcome %s, %d clocks against the bound of %d",
                  OUTCOMES[outcome], clocks, BUILD_BOUND)
    assert clocks <= BUILD_BOUND

    dut._log.info("40 terms with random LUTs and powers, of which the build keeps 24, random bank waits")
    bench.wait_chance = 0.3
    basis = [(int(rng.integers(0, 16)), int(rng.integers(0, 8))) for _ in range(MAX_BASIS)]
    coefs = [complex(*rng.uniform(-0.5, 0.5, 2)) for _ in range(MAX_BASIS)]
    outcome, clocks = await bench.build(coefs, basis, MAX_BASIS)
    bench.check("waits", coefs, basis, MAX_BASIS, outcome)
    dut._log.info("waits: outcome %s, %d clocks", OUTCOMES[outcome], clocks)
    bench.wait_chance = 0.0


@cocotb.test()
async def saturation(dut):
    """Entries at and beyond the Q2.16 range, a NaN, and the rounding at the limits."""
    bench = Bench(dut)
    await bench.reset()
    basis = [(0, 0), (1, 0), (2, 0), (3, 0), (4, 1), (5, 7), (6, 0)] + [(0, 0)] * 33

    dut._log.info("exact limits fit, values that round past them saturate")
    coefs = [complex(-2.0, 131071 / 65536), complex(-2.0 - 2.0 ** -17, 131070.5 / 65536),
             complex(131071.49 / 65536, -131072.49 / 65536), 0j, 0j, 0j, 0j] + [0j] * 33
    outcome, clocks = await bench.build(coefs, basis, 4)
    saturated = bench.check("limits", coefs, basis, 4, outcome)
    assert not saturated and outcome == OUTCOME_OK, "an exact limit saturated"
    entries = dict(bench.writes)
    assert entries[0] == -131072 and entries[1] == 131071
    assert entries[1 << 7] == -131072 and entries[(1 << 7) | 1] == 131070, "ties not to even"
    dut._log.info("limits: outcome %s, %d clocks", OUTCOMES[outcome], clocks)

    coefs[1] = complex(-2.0 - 2.0 ** -15, 131072 / 65536)
    outcome, clocks = await bench.build(coefs, basis, 4)
    saturated = bench.check("over the limits", coefs, basis, 4, outcome)
    assert saturated and outcome == OUTCOME_DIVERGING
    dut._log.info("over the limits: outcome %s, %d clocks", OUTCOMES[outcome], clocks)

    dut._log.info("a power term that saturates only at the top nodes, an infinite and a NaN coefficient")
    coefs = [1 + 0j, 0j, 0j, 0j, complex(2.5, -0.5), complex(float("inf"), 0.0),
             complex(float("nan"), 1.0)] + [0j] * 33
    outcome, clocks = await bench.build(coefs, basis, 7)
    saturated = bench.check("top nodes", coefs, basis, 7, outcome)
    assert saturated and outcome == OUTCOME_DIVERGING
    entries = dict(bench.writes)
    assert entries[(4 << 7) | (60 << 1)] in (131070, 131071) and entries[(4 << 7) | (40 << 1)] < 131071
    assert entries[(5 << 7)] == 0, "infinity times a zero node must be a NaN, written as zero"
    assert entries[(6 << 7)] == 0 and entries[(6 << 7) | 1] == 0, "a NaN part must zero the whole entry"
    dut._log.info("top nodes: outcome %s, %d clocks", OUTCOMES[outcome], clocks)

    # LUT 4 reaches 2.5 * i / 64 and first passes the range at node 52
    dut._log.info("fit nodes below, at and above the first clamped node")
    coefs = [1 + 0j, 0j, 0j, 0j, complex(2.5, -0.5)] + [0j] * 35
    for fit, want, count in ((39, OUTCOME_OK, 0), (40, OUTCOME_OK, 12), (51, OUTCOME_OK, 12),
                             (52, OUTCOME_DIVERGING, 12), (0, OUTCOME_OK, 0), (LAST_NODE, OUTCOME_DIVERGING, 12)):
        name = f"fit node {fit}"
        outcome, clocks = await bench.build(coefs, basis, 5, fit=fit)
        bench.check(name, coefs, basis, 5, outcome)
        entries = dict(bench.writes)
        limit = node_limit(fit)
        held = [(entries[(4 << 7) | (node << 1)], entries[(4 << 7) | (node << 1) | 1]) for node in range(limit, ENTRIES)]
        assert len(set(held)) == 1, f"{name}: entries above the limit differ from the limit's"
        dut._log.info("%s: outcome %s, %d clamped, LUT 4 entry %s from node %d up, %d clocks", name,
                      OUTCOMES[outcome], int(dut.clamped.value), held[0], limit, clocks)
        assert outcome == want, f"{name}: outcome {OUTCOMES[outcome]}"
        assert int(dut.clamped.value) == count
        for node in range(52, limit + 1):
            entry = complex(entries[(4 << 7) | (node << 1)], entries[(4 << 7) | (node << 1) | 1])
            assert abs(np.angle(entry / complex(2.5, -0.5))) < 2e-5, f"{name}: node {node} lost its phase"


@cocotb.test()
async def held_node(dut):
    """A louder signal over a table that clamps or holds, and a clamp below the held node of its LUT."""
    bench = Bench(dut)
    await bench.reset()
    basis = [(0, 0), (1, 0), (2, 0), (3, 0), (4, 1)] + [(0, 0)] * 35

    def held_at(lut4, others=ENTRIES):
        return [lut4 if lut == 4 else others for lut in range(TERMS)]

    # LUT 4 reaches 2.5 * i / 64 and first passes the range at node 52
    coefs = [1 + 0j, 0j, 0j, 0j, complex(2.5, -0.5)] + [0j] * 35
    dut._log.info("a table clamped from node 52 meets a louder signal with fit node 56")
    cases = (
        ("LUT 4 clamped in service from node 52", 56, held_at(52), OUTCOME_OK, 52),
        ("LUT 4 clamped in service from node 53", 56, held_at(53), OUTCOME_DIVERGING, 52),
        ("LUT 4 held in service from node 45", 56, held_at(45), OUTCOME_OK, 52),
        ("other LUTs held from node 0", 56, held_at(ENTRIES, 0), OUTCOME_DIVERGING, 52),
        ("software coefficients", 56, held_at(ENTRIES), OUTCOME_DIVERGING, 52),
        ("no clamp, fit node 30", 30, held_at(50), OUTCOME_OK, 43),
        ("no clamp, fit node 39", 39, held_at(ENTRIES), OUTCOME_OK, 52),
        ("clamp at the limit, fit node 40", 40, held_at(0, 0), OUTCOME_OK, 52),
        ("every node held", 63, held_at(0, 0), OUTCOME_OK, 52),
    )
    for name, fit, held_in, want, held in cases:
        outcome, clocks = await bench.build(coefs, basis, 5, fit=fit, held_in=held_in)
        bench.check(name, coefs, basis, 5, outcome)
        seen = unpack_held(int(dut.held_node.value))
        dut._log.info("%s: fit node %d, outcome %s, %d clamped, held nodes %s, %d clocks",
                      name, fit, OUTCOMES[outcome], int(dut.clamped.value), seen, clocks)
        assert outcome == want, f"{name}: outcome {OUTCOMES[outcome]}"
        assert seen[4] == held, f"{name}: held node of LUT 4 is {seen[4]}"

    dut._log.info("a LUT that clamps one node and comes back into range, beside one that clamps to the top")
    # LUT 2 is 2.1 - 3 alpha^2 and passes the range only at nodes 0 to 11
    basis = [(0, 0), (1, 0), (2, 0), (2, 2), (4, 1)] + [(0, 0)] * 35
    coefs = [1 + 0j, 0j, complex(2.1, 0.0), complex(-3.0, 0.0), complex(2.5, -0.5)] + [0j] * 35
    outcome, clocks = await bench.build(coefs, basis, 5, fit=40)
    bench.check("two LUTs", coefs, basis, 5, outcome)
    seen = unpack_held(int(dut.held_node.value))
    dut._log.info("two LUTs: outcome %s, held nodes %s", OUTCOMES[outcome], seen)
    assert outcome == OUTCOME_DIVERGING and seen[2] == 53 and seen[4] == 52

    dut._log.info("the same table in service: the clamp at node 0 of LUT 2 still refuses")
    outcome, clocks = await bench.build(coefs, basis, 5, fit=40, held_in=seen)
    bench.check("two LUTs again", coefs, basis, 5, outcome)
    assert outcome == OUTCOME_DIVERGING


@cocotb.test()
async def refusal_and_cancel(dut):
    """A refused write stops the build, a cancel ends it without done, and a build follows."""
    bench = Bench(dut)
    await bench.reset()
    basis = reset_basis()
    coefs = identity_coefs(basis)

    dut._log.info("the bank refuses write 300")
    bench.refuse_at = 300
    outcome, clocks = await bench.build(coefs, basis, BUILD_BASIS)
    assert outcome == OUTCOME_DIVERGING, f"refused build reported {outcome}"
    await ClockCycles(dut.clk, 20)
    assert len(bench.writes) == 300, f"{len(bench.writes)} writes around a refusal"
    dut._log.info("refused: diverging after %d clocks and %d writes", clocks, len(bench.writes))

    dut._log.info("cancel after 1000 clocks with bank waits")
    bench.wait_chance = 0.5
    outcome, clocks = await bench.build(coefs, basis, BUILD_BASIS, cancel_after=1000)
    assert outcome is None
    for _ in range(40):
        await FallingEdge(dut.clk)
        assert not int(dut.done.value) >> 4 & 1, "done after a cancel"
    count = len(bench.writes)
    await ClockCycles(dut.clk, 20)
    assert len(bench.writes) == count and not int(dut.bank_req.value) >> 49 & 1, "writes after a cancel"
    dut._log.info("cancelled after %d writes", count)
    bench.wait_chance = 0.0

    dut._log.info("a full build after the cancel")
    coefs = [complex(0.9, 0.1)] + [complex(0.01 * t, -0.02 * t) for t in range(1, MAX_BASIS)]
    outcome, clocks = await bench.build(coefs, basis, BUILD_BASIS)
    bench.check("after cancel", coefs, basis, BUILD_BASIS, outcome)
    dut._log.info("after cancel: outcome %s, %d clocks", OUTCOMES[outcome], clocks)


def test_lut_builder_smoke():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_lut_builder", "test_lut_builder_smoke", here,
        filelists=("rtl/common.f", "rtl/engine.f"),
        build_name="lut-builder-smoke", testcase=["builds", "saturation", "held_node", "refusal_and_cancel"])
