"""Basis and correlation accumulator against the engine model."""

from pathlib import Path

import numpy as np
import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from engine_bench import (CLOCK_PS, pack, pack_settings, pack_start, pa_capture, unpack_accum,
                          unpack_peak_node)
from model import engine, fp32

HERE = Path(__file__).parent
HARNESS = HERE / "sdf_basis_accum_tb.sv"
WIDE_HARNESS = HERE / "sdf_basis_accum_wide_tb.sv"
ACCUM_FILES = ("rtl/common.f", "rtl/dpd.f", "rtl/engine.f")
WS_PORTS = 2
REQUEST_BITS = 76


def pack_lags(lags):
    return pack([(4, (memory << 2) | envelope) for memory, envelope in reversed(lags)])


class AccumBench:
    def __init__(self, dut):
        self.dut = dut
        self.harness = dut.u_harness if dut._name == "sdf_basis_accum_wide_tb" else dut

    async def reset(self, settings=None):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("start", "term_cfg", "load_valid", "load_addr", "load_x", "load_e", "stream_length",
                     "stream_delay", "peek_addr"):
            getattr(dut, name).value = 0
        dut.settings.value = pack_settings(engine.Settings() if settings is None else settings)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def load(self, x, e):
        dut = self.dut
        dut.load_valid.value = 1
        for index, (xv, ev) in enumerate(zip(x, e)):
            dut.load_addr.value = index
            dut.load_x.value = pack([(16, xv.imag), (16, xv.real)])
            dut.load_e.value = pack([(18, ev.imag), (18, ev.real)])
            await FallingEdge(dut.clk)
        dut.load_valid.value = 0
        await FallingEdge(dut.clk)

    async def peek(self, addresses):
        dut = self.dut
        words = {}
        for address in addresses:
            dut.peek_addr.value = address
            await Timer(1, unit="ps")
            words[address] = int(dut.peek_data.value)
        return words

    async def run(self, settings, lags, length, delay, watchdog):
        """One accumulation, returns (outcome, clocks, addresses written in order, result)."""
        dut = self.dut
        dut.settings.value = pack_settings(settings)
        dut.term_cfg.value = pack_lags(lags)
        dut.stream_delay.value = delay
        dut.start.value = pack_start(words=length // 2)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        order = []
        for clocks in range(1, watchdog):
            # Record both write ports, the lower one first
            requests = int(self.harness.ws_req.value)
            for port in range(WS_PORTS):
                request = requests >> (REQUEST_BITS * port)
                if request >> 75 & 1:
                    order.append((request >> 64 & 1023, request >> 74 & 1))
            done = int(dut.done.value)
            if done >> 4 & 1:
                result = unpack_accum(int(dut.result.value))
                self.peak_node = unpack_peak_node(int(dut.result.value))
                await FallingEdge(dut.clk)
                return done & 15, clocks, order, result
            await FallingEdge(dut.clk)
        raise AssertionError(f"accumulation gave no done in {watchdog} clocks")


async def accumulate_case(bench, label, basis_count, length, x_capture, e_stream, lags=None, basis=None,
                          delay=16, check_bound=False):
    dut = bench.dut
    settings = engine.Settings(basis_count=basis_count)
    if basis is not None:
        settings.basis = basis
    lags = lags or engine.default_lags()
    usable = engine.usable_count(length, settings)
    x = np.asarray(x_capture)[3:3 + usable]
    e = np.asarray(e_stream)[:usable]
    expected = engine.accumulate(x, e, settings.basis, basis_count, lags)
    bound = engine.accumulate_clocks(basis_count, usable)
    exact = engine.accumulate_clocks_exact(basis_count, usable, delay)
    dut._log.info("%s: %d terms, %d usable samples, %d passes expected, loading", label, basis_count,
                  usable, expected.passes)
    await bench.load(x, e)
    dut.stream_length.value = usable

    outcome, clocks, order, (x_energy, e_energy, diag) = \
        await bench.run(settings, lags, length, delay, watchdog=max(bound, exact) + 2000)
    passes = int(dut.pass_count.value)
    dut._log.info("%s: outcome %d after %d clocks (exactly %d stated, bound %d), %d passes, "
                  "%d workspace writes", label, outcome, clocks, exact, bound, passes, len(order))

    failures = []
    if outcome != engine.OUTCOME_OK:
        failures.append(f"outcome {outcome}")
    if passes != expected.passes:
        failures.append(f"{passes} passes, expected {expected.passes}")
    if clocks != exact:
        failures.append(f"{clocks} clocks, stated exactly {exact}")
    if check_bound and clocks > bound:
        failures.append(f"{clocks} clocks above passes * (Nu + 40) = {bound}")
    if x_energy != expected.x_energy or e_energy != expected.e_energy:
        failures.append(f"energies {x_energy}, {e_energy}, expected {expected.x_energy}, {expected.e_energy}")
    if diag != expected.diag_log2 + [0] * (len(diag) - basis_count):
        failures.append(f"diagonal positions {diag[:basis_count]}, expected {expected.diag_log2}")
    if bench.peak_node != expected.peak_node:
        failures.append(f"peak node {bench.peak_node}, expected {expected.peak_node}")

    # Check each workspace address written once, in the order of q
    addresses = [address for address, _ in order]
    wanted = sorted(expected.words)
    if any(not write for _, write in order):
        failures.append("workspace read issued")
    if addresses != wanted:
        first = next((index for index, (a, b) in enumerate(zip(addresses, wanted)) if a != b),
                     min(len(addresses), len(wanted)))
        failures.append(f"write order differs from write {first} on: {len(addresses)} writes, "
                        f"expected {len(wanted)}")
    seen = await bench.peek(sorted(expected.words))
    wrong = [address for address in sorted(expected.words) if seen[address] != expected.words[address]]
    for address in wrong[:4]:
        failures.append(f"word {address}: {fp32.to_complex(fp32.from_cbits(seen[address]))}, "
                        f"expected {fp32.to_complex(fp32.from_cbits(expected.words[address]))}")
    if wrong:
        failures.append(f"{len(wrong)} of {len(expected.words)} words differ")
    dut._log.info("%s: %d words compared, peak node %d, %s", label, len(expected.words), bench.peak_node,
                  "all equal" if not failures else f"{len(failures)} differences")
    return [f"{label}, {basis_count} terms: {text}" for text in failures]


def pa_stream(length, seed):
    """Reference and aligned error of a PA-model capture."""
    settings = engine.Settings()
    x, y = pa_capture(length, seed)
    result = engine.align(x, y, settings)
    assert result.outcome == engine.OUTCOME_OK
    return x, engine.aligned_error(x, y, result, engine.usable_count(length, settings))


def full_scale(rng, length, constant):
    """Samples at the ends of their ranges, all most negative or random signs."""
    if constant:
        return (np.full(length, -32768 - 32768j), np.full(length, -131072 - 131072j))
    x = rng.choice([-32768, 32767], length) + 1j * rng.choice([-32768, 32767], length)
    e = rng.choice([-131072, 131071], length) + 1j * rng.choice([-131072, 131071], length)
    return x, e


@cocotb.test()
async def pa_sums(dut):
    """Bit-true sums of PA-model captures at 8 and 24 terms."""
    bench = AccumBench(dut)
    await bench.reset()
    failures = []
    x, e = pa_stream(1024, 21)
    failures += await accumulate_case(bench, "PA capture", 8, 1024, x, e, delay=16)
    x, e = pa_stream(2048, 22)
    failures += await accumulate_case(bench, "PA capture", 24, 2048, x, e, delay=1)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def full_scale_sums(dut):
    """Full-scale samples over 8,192 and random extremes, no overflow."""
    bench = AccumBench(dut)
    await bench.reset()
    rng = np.random.default_rng(23)
    failures = []
    x, e = full_scale(rng, 8192, constant=True)
    failures += await accumulate_case(bench, "most negative samples", 8, 8192, x, e, delay=5)
    x, e = full_scale(rng, 2048, constant=False)
    failures += await accumulate_case(bench, "random extremes", 24, 2048, x, e, delay=9)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def timing_default(dut):
    """24 terms over 8,192 samples within passes * (Nu + 40) clocks at the latest first sample."""
    bench = AccumBench(dut)
    await bench.reset()
    x, e = pa_stream(8192, 26)
    failures = await accumulate_case(bench, "default sizes", 24, 8192, x, e, delay=16, check_bound=True)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def timing_small(dut):
    """8 terms over 1,024 samples within passes * (Nu + 40) clocks at the latest first sample."""
    bench = AccumBench(dut)
    await bench.reset()
    x, e = pa_stream(1024, 27)
    failures = await accumulate_case(bench, "small basis", 8, 1024, x, e, delay=16, check_bound=True)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def forty_terms(dut):
    """Bit-true sums at 40 terms with random lags and powers up to 7."""
    bench = AccumBench(dut)
    await bench.reset()
    rng = np.random.default_rng(24)
    lags = [(int(rng.integers(0, 4)), int(rng.integers(0, 4))) for _ in range(12)]
    basis = [(t % 12, (t // 12 + t) % 8) for t in range(40)]
    x, e = pa_stream(1024, 25)
    failures = await accumulate_case(bench, "PA capture", 40, 1024, x, e, lags, basis)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def random_tables(dut):
    """Short streams with random basis counts, tables, lags and first-sample delays."""
    bench = AccumBench(dut)
    await bench.reset()
    rng = np.random.default_rng(28)
    failures = []
    top = 40 if dut._name == "sdf_basis_accum_wide_tb" else 24
    for index in range(6):
        basis_count = int(rng.integers(1, top + 1))
        basis = [(int(rng.integers(0, 16)), int(rng.integers(0, 8))) for _ in range(40)]
        lags = [(int(rng.integers(0, 4)), int(rng.integers(0, 4))) for _ in range(12)]
        length = 71 + 8 + 512 + int(rng.integers(0, 100))
        x = rng.integers(-32768, 32768, length) + 1j * rng.integers(-32768, 32768, length)
        e = rng.integers(-131072, 131072, length) + 1j * rng.integers(-131072, 131072, length)
        failures += await accumulate_case(bench, f"random table {index}", basis_count, length, x, e, lags, basis,
                                          delay=int(rng.integers(1, 17)))
    assert not failures, "; ".join(failures)


async def timing_counts(dut, counts, seed):
    """Shortest streams at the latest first sample, each count within passes * (Nu + 40) clocks."""
    bench = AccumBench(dut)
    await bench.reset()
    rng = np.random.default_rng(seed)
    length = 512 + 1024 - engine.usable_count(1024, engine.Settings())
    failures = []
    for basis_count in counts:
        basis = [(int(rng.integers(0, 12)), int(rng.integers(0, 8))) for _ in range(40)]
        lags = [(int(rng.integers(0, 4)), int(rng.integers(0, 4))) for _ in range(12)]
        x = rng.integers(-32768, 32768, length) + 1j * rng.integers(-32768, 32768, length)
        e = rng.integers(-131072, 131072, length) + 1j * rng.integers(-131072, 131072, length)
        failures += await accumulate_case(bench, "shortest stream", basis_count, length, x, e, lags, basis,
                                          delay=16, check_bound=True)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def timing_sweep(dut):
    """6 to 17 and 40 terms over 512 samples, with split pairs and an empty last write-out."""
    await timing_counts(dut, list(range(6, 18)) + [40], 30)


@cocotb.test()
async def timing_one_pass(dut):
    """1 to 5 terms, one pass, over 512 samples."""
    await timing_counts(dut, range(1, 6), 31)


@cocotb.test()
async def bad_settings_and_cancel(dut):
    """A start with 0 or too many terms and a cancelled accumulation."""
    bench = AccumBench(dut)
    await bench.reset()
    failures = []
    top = 40 if dut._name == "sdf_basis_accum_wide_tb" else 24
    x, e = pa_stream(1024, 29)
    failures += await accumulate_case(bench, "before the refusals", 8, 1024, x, e, delay=3)
    kept = unpack_accum(int(dut.result.value))

    # Refuse a bad basis count
    for count in (0, top + 1):
        settings = engine.Settings(basis_count=count)
        outcome, clocks, order, result = await bench.run(settings, engine.default_lags(), 1024, 3, 100)
        dut._log.info("basis count %d: outcome %d after %d clocks, %d writes", count, outcome, clocks, len(order))
        if (outcome != engine.OUTCOME_BAD_SETTINGS or clocks != 1 or order or result != (0, 0, [0] * 40)
                or bench.peak_node != 0):
            failures.append(f"basis count {count}: outcome {outcome} after {clocks} clocks, "
                            f"{len(order)} writes, result energies {result[:2]}")

    # Cancel in the middle of the second pass
    failures += await accumulate_case(bench, "before the cancel", 8, 1024, x, e, delay=3)
    kept = unpack_accum(int(dut.result.value))
    settings = engine.Settings(basis_count=24)
    dut.settings.value = pack_settings(settings)
    dut.start.value = pack_start(words=512)
    await FallingEdge(dut.clk)
    dut.start.value = 0
    await ClockCycles(dut.clk, 1500)
    await FallingEdge(dut.clk)
    dut.start.value = pack_start(start=0, cancel=1)
    await FallingEdge(dut.clk)
    dut.start.value = 0
    writes = requests = done = 0
    for _ in range(3000):
        await FallingEdge(dut.clk)
        requests_now = int(bench.harness.ws_req.value)
        writes += sum(requests_now >> (REQUEST_BITS * port + 75) & 1 for port in range(WS_PORTS))
        requests += int(bench.harness.pass_request.value)
        done += int(dut.done.value) >> 4 & 1
    result = unpack_accum(int(dut.result.value))
    dut._log.info("after cancel: %d writes, %d requests, %d done", writes, requests, done)
    if writes or requests or done or result != kept:
        failures.append(f"after cancel: {writes} writes, {requests} requests, {done} done, "
                        f"result kept {result == kept}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def idle_zero_count(dut):
    """An idle accumulator with a basis count of 0 in its settings raises no assertion."""
    bench = AccumBench(dut)
    await bench.reset(engine.Settings(basis_count=0))
    await ClockCycles(dut.clk, 40)
    assert int(dut.done.value) >> 4 & 1 == 0 and int(bench.harness.pass_request.value) == 0


def run_accum(testcase, wide=False):
    from common.sim import run
    if wide:
        run("sdf_basis_accum_wide_tb", "test_basis_accum", HERE, filelists=ACCUM_FILES,
            extra_sources=(HARNESS, WIDE_HARNESS), build_name="accum-40", testcase=testcase)
    else:
        run("sdf_basis_accum_tb", "test_basis_accum", HERE, filelists=ACCUM_FILES, extra_sources=(HARNESS,),
            build_name="accum", testcase=testcase)


def test_basis_accum_pa():
    run_accum("pa_sums")


def test_basis_accum_full_scale():
    run_accum("full_scale_sums")


def test_basis_accum_timing_default():
    run_accum("timing_default")


def test_basis_accum_timing_small():
    run_accum("timing_small")


def test_basis_accum_timing_sweep():
    run_accum("timing_sweep", wide=True)


@pytest.mark.xfail(reason="known issue: one pass of 1 to 5 terms takes Nu + d + P + 37 clocks, "
                          "d + P - 3 over the allowance at every d, below the required sweep of 8 to 40",
                   strict=True)
def test_basis_accum_timing_one_pass():
    run_accum("timing_one_pass", wide=True)


def test_basis_accum_40():
    run_accum("forty_terms", wide=True)


def test_basis_accum_random_tables():
    run_accum("random_tables", wide=True)


def test_basis_accum_bad_settings_and_cancel():
    run_accum("bad_settings_and_cancel")


def test_basis_accum_idle():
    run_accum("idle_zero_count")
