"""FP32 adder against the engine's arithmetic model."""

import random
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model import fp32

# Pipeline depth of sdf_fp_add (ADD_LATENCY of the solver package)
ADD_LATENCY = 4

INF = 0x7F800000
NEG_INF = 0xFF800000
NAN = 0x7FC00000
MAX = 0x7F7FFFFF
ONE = 0x3F800000
SUBNORMAL = 0x00000123


def expected(a, b, subtract):
    """Bits of a + b or a - b in the model, NaN as the quiet NaN."""
    x, y = fp32.from_bits(a), fp32.from_bits(b)
    value = fp32.sub(x, y) if subtract else fp32.add(x, y)
    return fp32.to_bits(value)


def operands(rng):
    """Special pairs first, then random finite words of close and distant exponents."""
    specials = [INF, NEG_INF, NAN, MAX, MAX | 0x80000000, ONE, 0x80000000, 0, SUBNORMAL]
    pairs = [(a, b, s) for a in specials for b in specials for s in (0, 1)]
    for _ in range(2000):
        exponent = rng.randrange(1, 255)
        spread = rng.choice((0, 1, 2, 24, 30, 200))
        other = min(254, max(1, exponent + rng.randrange(-spread, spread + 1)))
        a = (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)
        b = (rng.getrandbits(1) << 31) | (other << 23) | rng.getrandbits(23)
        pairs.append((a, b, rng.getrandbits(1)))
    return pairs


@cocotb.test()
async def sums_and_special_values(dut):
    """Every sum and difference bit-equal to the model, also with infinite, NaN, zero and subnormal operands."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = random.Random(7)
    pairs = operands(rng)
    dut._log.info(f"driving {len(pairs)} operand pairs")

    # Drive one pair per clock and compare the output ADD_LATENCY clocks later
    sent = []
    mismatches = []
    for clock in range(len(pairs) + ADD_LATENCY):
        await FallingEdge(dut.clk)
        if clock < len(pairs):
            a, b, subtract = pairs[clock]
            dut.a.value = a
            dut.b.value = b
            dut.subtract.value = subtract
            sent.append(pairs[clock])
        if clock >= ADD_LATENCY:
            a, b, subtract = sent[clock - ADD_LATENCY]
            seen = int(dut.y.value)
            want = expected(a, b, subtract)
            if seen != want:
                mismatches.append((a, b, subtract, want, seen))
        await RisingEdge(dut.clk)

    for a, b, subtract, want, seen in mismatches[:10]:
        dut._log.error(f"{a:08x} {'-' if subtract else '+'} {b:08x}: expected {want:08x}, seen {seen:08x}")
    assert not mismatches, f"{len(mismatches)} of {len(pairs)} results differ from the model"
    dut._log.info("every result equal to the model")


def test_fp_add():
    from common.sim import run
    here = Path(__file__).resolve().parent
    run("sdf_fp_add", "test_fp_add", here)
