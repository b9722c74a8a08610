"""Sine and cosine generator: every phase word bit-true, latency and SFDR."""

from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model.sincos import LATENCY, sincos


def sfdr_db(cos_out, sin_out):
    """Spurious-free dynamic range of a complex tone, Nuttall window."""
    from scipy.signal import windows
    tone = (np.asarray(cos_out) + 1j * np.asarray(sin_out)) * windows.nuttall(len(cos_out))
    power = np.abs(np.fft.fft(tone)) ** 2
    peak = int(np.argmax(power))
    spurs = power.copy()
    spurs[np.arange(peak - 12, peak + 13) % len(power)] = 0
    return 10 * np.log10(power[peak] / spurs.max())


@cocotb.test()
async def every_phase(dut):
    """Sweep all 65,536 phase words and compare with the model."""
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    phases = list(range(1 << 16)) + [0x1234, 0xFFFF, 0x8000, 0x4000]
    expect_cos, expect_sin = sincos(phases)
    seen_cos, seen_sin = [], []
    for cycle in range(len(phases) + LATENCY):
        await FallingEdge(dut.clk)
        if cycle >= LATENCY:
            seen_cos.append(dut.cos_out.value.to_signed())
            seen_sin.append(dut.sin_out.value.to_signed())
        dut.phase.value = phases[cycle] if cycle < len(phases) else 0
        if cycle % 16384 == 0:
            dut._log.info("phase %d of %d", cycle, len(phases))
    mismatch = [n for n in range(len(phases))
                if (seen_cos[n], seen_sin[n]) != (expect_cos[n], expect_sin[n])]
    assert not mismatch, (f"{len(mismatch)} mismatches, first phase {phases[mismatch[0]]:#x}: "
                          f"seen {seen_cos[mismatch[0]]},{seen_sin[mismatch[0]]} expected "
                          f"{expect_cos[mismatch[0]]},{expect_sin[mismatch[0]]}")
    angle = 2 * np.pi * np.arange(1 << 16) / (1 << 16)
    error = max(np.max(np.abs(np.array(seen_cos[:1 << 16]) - 32767 * np.cos(angle))),
                np.max(np.abs(np.array(seen_sin[:1 << 16]) - 32767 * np.sin(angle))))
    dut._log.info("all phases match, largest error %.3f LSB", error)
    assert error < 1.0


@cocotb.test()
async def tone_sfdr(dut):
    """SFDR of a tone driven from 32-bit phase increments."""
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    length = 1 << 14
    worst = 1e9
    for increment in (0x01234567, 0x3A5B7C9D, 0x00A3D70B):
        accumulator = (np.arange(length, dtype=np.uint64) * increment) & 0xFFFFFFFF
        phases = [int(p) for p in accumulator >> 16]
        seen_cos, seen_sin = [], []
        for cycle in range(length + LATENCY):
            await FallingEdge(dut.clk)
            if cycle >= LATENCY:
                seen_cos.append(dut.cos_out.value.to_signed())
                seen_sin.append(dut.sin_out.value.to_signed())
            dut.phase.value = phases[cycle] if cycle < length else 0
        sfdr = sfdr_db(seen_cos, seen_sin)
        worst = min(worst, sfdr)
        dut._log.info("increment %#010x SFDR %.1f dBc", increment, sfdr)
    assert worst >= 90.0, f"SFDR {worst:.1f} dBc below 90 dBc"


def test_sincos():
    from common.sim import run
    run("sdf_sincos", "test_sincos", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/combiner.f"), build_name="comb-sincos")
