"""Accumulator smoke test: short captures against a direct numpy computation of the sums."""

import math
import random
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

MAX_BASIS = 24
MAX_BASIS_LIMIT = 40
LANES = 32
DPD_TERMS = 12
WARMUP = 3
WS_CORR = 820
WS_GAIN = 980
OUTCOME_OK = 0
OUTCOME_BAD_SETTINGS = 6
TIMEOUT = 100000
DEFAULT_BUDGET = 89771

# Clocks of an accumulation outside its passes and the last write-out: start
# to the first request, the pipeline from the stream to the accumulators,
# conversion and done
FIXED_CLOCKS = 37

# A 1,024-sample capture with the lag range 0 to 15 leaves 1,001 usable samples
CAPTURE = 1024
USABLE = CAPTURE - 15 - 8


# Struct packing, most significant field first
def pack(fields):
    word = 0
    for width, field in fields:
        word = (word << width) | (int(field) & ((1 << width) - 1))
    return word


def pack_start(start=1, cancel=0):
    return pack([(1, start), (2, 0), (1, cancel), (2, 0), (1, 0), (13, CAPTURE // 2)])


def pack_settings(basis, basis_count):
    fields = []
    for term in reversed(range(MAX_BASIS_LIMIT)):
        j, k = basis[term] if term < len(basis) else (0, 0)
        fields.append((7, (j << 3) | k))
    fields += [(6, basis_count), (8, 0), (4, 1), (16, 0x8000), (6, 16),
               (32, 0), (32, 0x3F000000), (32, 0x37800000), (32, 0x3E800000),
               (32, 0x40000000), (32, 0), (32, 0x3F800000)]
    return pack(fields)


def pack_lags(lags):
    return pack([(4, (m << 2) | l) for m, l in reversed(lags)])


def unpack_result(word):
    diag = [(word >> (6 * i)) & 0x3F for i in range(MAX_BASIS_LIMIT)]
    e_energy = (word >> 240) & ((1 << 50) - 1)
    x_energy = (word >> 290) & ((1 << 50) - 1)
    return x_energy, e_energy, diag


def fp32_bits(number):
    """Round an integer once to FP32, nearest even, and return its bits."""
    if number == 0:
        return 0
    sign = 1 if number < 0 else 0
    magnitude = abs(number)
    shift = magnitude.bit_length() - 24
    if shift > 0:
        mant, rest = magnitude >> shift, magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and mant & 1):
            mant += 1
        magnitude = mant << shift
    value = np.float32(float(magnitude))
    return int(np.array(value, dtype=np.float32).view(np.uint32)) | (sign << 31)


def reference(x, e, lags, basis):
    """Sums of the accumulator from the stream samples, with plain integer arithmetic."""
    count = len(x)
    xi = np.array([s.real for s in x], dtype=np.int64)
    xq = np.array([s.imag for s in x], dtype=np.int64)
    ei = np.array([s.real for s in e], dtype=np.int64)
    eq = np.array([s.imag for s in e], dtype=np.int64)
    amplitude = np.array([min(math.isqrt(int(a) * int(a) + int(b) * int(b)), 32767)
                          for a, b in zip(xi, xq)], dtype=np.int64)
    powers = [np.full(count, 131072, dtype=np.int64)]
    for _ in range(7):
        powers.append((powers[-1] * amplitude + 16384) >> 15)
    used = np.arange(WARMUP, count)
    phi = []
    for j, k in basis:
        if j >= DPD_TERMS:
            phi.append((np.zeros(len(used), dtype=np.int64),) * 2)
            continue
        m, l = lags[j]
        p = powers[k][used - l]
        phi.append(((xi[used - m] * p + 65536) >> 17, (xq[used - m] * p + 65536) >> 17))
    x_used = (xi[used], xq[used])
    e_used = (ei[used], eq[used])

    def conj_dot(a, b):
        return (int(a[0] @ b[0] + a[1] @ b[1]), int(a[0] @ b[1] - a[1] @ b[0]))

    size = len(basis)
    words = {}
    diag = [0] * MAX_BASIS_LIMIT
    q = 0
    for i in range(size):
        for j in range(i, size):
            words[q] = conj_dot(phi[i], phi[j])
            if i == j:
                diag[i] = max(words[q][0].bit_length() - 1, 0)
            q += 1
    for i in range(size):
        words[WS_CORR + i] = conj_dot(phi[i], e_used)
    for t in range(size):
        words[WS_GAIN + t] = conj_dot(x_used, phi[t])
    x_energy = conj_dot(x_used, x_used)[0]
    e_energy = conj_dot(e_used, e_used)[0]
    return words, x_energy, e_energy, diag


def pass_count(size):
    return (size * (size + 1) // 2 + 2 * size + 2 + LANES - 1) // LANES


def last_write_clocks(size):
    """Write clocks of the last pass, a pair of lanes per clock unless both words are in one bank."""
    gram = size * (size + 1) // 2
    addresses = list(range(gram)) + [WS_CORR + i for i in range(size)] + [WS_GAIN + t for t in range(size)]
    last = addresses[LANES * (pass_count(size) - 1):]
    pairs = [last[index:index + 2] for index in range(0, len(last), 2)]
    return max(1, sum(2 if len(pair) == 2 and pair[0] % 2 == pair[1] % 2 else 1 for pair in pairs))


def accumulation_clocks(size, count, delay):
    """Clocks from start to done with alignment answering each request after delay clocks."""
    passes = pass_count(size)
    return passes * (count + delay) + last_write_clocks(size) + FIXED_CLOCKS


class Bench:
    def __init__(self, dut):
        self.dut = dut
        dut.start.value = 0
        dut.settings.value = 0
        dut.term_cfg.value = 0
        dut.load_valid.value = 0
        dut.load_addr.value = 0
        dut.load_x.value = 0
        dut.load_e.value = 0
        dut.stream_length.value = USABLE
        dut.stream_delay.value = 16
        dut.peek_addr.value = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    async def load(self, x, e):
        dut = self.dut
        dut._log.info("loading %d stream samples", len(x))
        for index, (xs, es) in enumerate(zip(x, e)):
            await FallingEdge(dut.clk)
            dut.load_valid.value = 1
            dut.load_addr.value = index
            dut.load_x.value = ((int(xs.imag) & 0xFFFF) << 16) | (int(xs.real) & 0xFFFF)
            dut.load_e.value = ((int(es.imag) & 0x3FFFF) << 18) | (int(es.real) & 0x3FFFF)
        await FallingEdge(dut.clk)
        dut.load_valid.value = 0
        dut.stream_length.value = len(x)

    async def start(self, basis, lags, basis_count=None):
        """Drive start for one clock and leave the next clock's falling edge current."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.settings.value = pack_settings(basis, len(basis) if basis_count is None else basis_count)
        dut.term_cfg.value = pack_lags(lags)
        dut.start.value = pack_start()
        await FallingEdge(dut.clk)
        dut.start.value = 0
        # The unit must hold its own copy of the settings
        dut.settings.value = 0
        dut.term_cfg.value = (1 << 48) - 1

    async def cancel(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = pack_start(start=0, cancel=1)
        await FallingEdge(dut.clk)
        dut.start.value = 0

    async def run(self, basis, lags, basis_count=None):
        """Start and return the outcome and the clock of done, counted from the clock of start."""
        dut = self.dut
        await self.start(basis, lags, basis_count)
        clocks = 1
        while True:
            done = int(dut.done.value)
            if done >> 4:
                return done & 0xF, clocks
            await FallingEdge(dut.clk)
            clocks += 1
            assert clocks < TIMEOUT, "no done"

    async def peek(self, addr):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.peek_addr.value = addr
        await RisingEdge(dut.clk)
        return int(dut.peek_data.value)

    async def check(self, x, e, lags, basis, clocks):
        dut = self.dut
        words, x_energy, e_energy, diag = reference(x, e, lags, basis)
        size = len(basis)
        assert int(dut.write_count.value) == len(words), \
            f"{int(dut.write_count.value)} workspace writes, expected {len(words)}"
        assert int(dut.pass_count.value) == pass_count(size)
        mismatches = 0
        for addr, (re, im) in sorted(words.items()):
            seen = await self.peek(addr)
            expected = fp32_bits(re) | (fp32_bits(im) << 32)
            if seen != expected:
                mismatches += 1
                if mismatches <= 5:
                    dut._log.error("word %d: expected %016x (%d, %d), seen %016x",
                                   addr, expected, re, im, seen)
        dut._log.info("%d workspace words checked, %d mismatches", len(words), mismatches)
        assert mismatches == 0
        seen_x, seen_e, seen_diag = unpack_result(int(dut.result.value))
        assert seen_x == x_energy, f"x energy {seen_x}, expected {x_energy}"
        assert seen_e == e_energy, f"e energy {seen_e}, expected {e_energy}"
        assert seen_diag == diag, f"diagonal positions {seen_diag}, expected {diag}"
        delay = int(dut.stream_delay.value)
        expected_clocks = accumulation_clocks(size, len(x), delay)
        budget = pass_count(size) * (len(x) + 40)
        dut._log.info("%d terms, %d passes over %d samples, stream delay %d: %d clocks "
                      "(expected %d, pass budget %d)", size, pass_count(size), len(x), delay,
                      clocks, expected_clocks, budget)
        assert clocks == expected_clocks


def random_stream(rng, count, rms=6000.0):
    x = []
    e = []
    for _ in range(count):
        xi = int(round(rng.gauss(0.0, rms)))
        xq = int(round(rng.gauss(0.0, rms)))
        x.append(complex(max(-32768, min(32767, xi)), max(-32768, min(32767, xq))))
        e.append(complex(rng.randint(-131072, 131071), rng.randint(-131072, 131071)))
    return x, e


def random_basis(rng, size):
    pairs = [(j, k) for j in range(DPD_TERMS) for k in range(8)]
    return rng.sample(pairs, size)


def default_basis(size):
    return [(t, 0) if t < 4 else ((t - 4) % 12, 1 + (t - 4) // 12) for t in range(size)]


@cocotb.test()
async def sums_8_terms(dut):
    """Eight random terms on random lags over a 1,024-sample capture."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.reset()
    x, e = random_stream(rng, USABLE)
    lags = [(rng.randint(0, 3), rng.randint(0, 3)) for _ in range(DPD_TERMS)]
    basis = random_basis(rng, 8)
    await bench.load(x, e)
    outcome, clocks = await bench.run(basis, lags)
    assert outcome == OUTCOME_OK
    await bench.check(x, e, lags, basis, clocks)


@cocotb.test()
async def default_size_full_scale(dut):
    """Full-scale samples over the usable part of an 8,192-sample capture, 24 terms, 11 passes."""
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.reset()
    count = 8192 - 63 - 8
    corners = [-32768, 32767]
    x = [complex(rng.choice(corners), rng.choice(corners)) for _ in range(count)]
    e = [complex(rng.choice([-131072, 131071]), rng.choice([-131072, 131071]))
         for _ in range(count)]
    lags = [(t % 4, (t // 4) % 4) for t in range(DPD_TERMS)]
    basis = default_basis(MAX_BASIS)
    await bench.load(x, e)
    outcome, clocks = await bench.run(basis, lags)
    assert outcome == OUTCOME_OK
    await bench.check(x, e, lags, basis, clocks)
    dut._log.info("default sizes: %d clocks against %d in the slot table", clocks, DEFAULT_BUDGET)
    assert clocks <= DEFAULT_BUDGET


@cocotb.test()
async def pass_budget_8_terms(dut):
    """The 8-term accumulation of a 1,024-sample capture within passes * (Nu + 40) clocks."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.reset()
    x, e = random_stream(rng, USABLE)
    lags = [(rng.randint(0, 3), rng.randint(0, 3)) for _ in range(DPD_TERMS)]
    basis = random_basis(rng, 8)
    await bench.load(x, e)
    outcome, clocks = await bench.run(basis, lags)
    assert outcome == OUTCOME_OK
    budget = pass_count(len(basis)) * (USABLE + 40)
    dut._log.info("%d clocks against a pass budget of %d", clocks, budget)
    assert clocks <= budget


@cocotb.test()
async def cancel_and_settings(dut):
    """Cancel in mid-pass, a refused basis count, then a short stream with a term outside the DPD."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.reset()
    x, e = random_stream(rng, USABLE, rms=12000.0)
    lags = [(rng.randint(0, 3), rng.randint(0, 3)) for _ in range(DPD_TERMS)]
    basis = random_basis(rng, 12)
    await bench.load(x, e)

    dut._log.info("cancel in the second pass")
    await bench.start(basis, lags)
    await ClockCycles(dut.clk, USABLE + 200)
    await bench.cancel()
    await ClockCycles(dut.clk, 5)
    assert int(dut.done.value) >> 4 == 0

    dut._log.info("basis count 0 and above the build")
    for count in (0, MAX_BASIS + 1):
        outcome, clocks = await bench.run(basis, lags, basis_count=count)
        assert outcome == OUTCOME_BAD_SETTINGS and clocks == 1
        assert int(dut.write_count.value) == 0

    dut._log.info("term 13 named in the basis, shortest stream, one-clock stream delay")
    basis[5] = (13, 2)
    dut.stream_delay.value = 1
    await bench.load(x[:512], e[:512])
    outcome, clocks = await bench.run(basis, lags)
    assert outcome == OUTCOME_OK
    await bench.check(x[:512], e[:512], lags, basis, clocks)


def test_basis_accum_smoke():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_basis_accum_tb", "test_basis_accum_smoke", here,
        filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_basis_accum_tb.sv",), build_name="basis-accum-smoke",
        testcase=["sums_8_terms", "default_size_full_scale", "cancel_and_settings"])


def test_basis_accum_pass_budget():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_basis_accum_tb", "test_basis_accum_smoke", here,
        filelists=("rtl/common.f", "rtl/dpd.f", "rtl/engine.f"),
        extra_sources=(here / "sdf_basis_accum_tb.sv",), build_name="basis-accum-smoke",
        testcase=["pass_budget_8_terms"])
